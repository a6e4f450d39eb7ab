// Input buffer checks of the merge lane picks.
module cnmp_host_mg_in_chk
  import cnmp_pkg::*;
  import cnmp_host_mg_pkg::*;
#(
    localparam int Depth = 2
) (
    input logic clk,
    input logic rst_n,

    // CHANNEL PORTS
    input logic        [NUM_CHANNELS-1:0] cp_mg_chunk_valid,
    input host_chunk_t [NUM_CHANNELS-1:0] cp_mg_chunk,
    input logic        [NUM_CHANNELS-1:0] mg_cp_chunk_ready,

    // BUFFERS AND PICKS
    input logic        [NUM_CHANNELS-1:0][    Depth-1:0] entry_valid_q,
    input logic        [NUM_CHANNELS-1:0]                head_idx_q,
    input host_chunk_t [NUM_CHANNELS-1:0]                head,
    input logic        [NUM_CHANNELS-1:0][MG_BANK_W-1:0] head_bank,
    input logic        [NUM_CHANNELS-1:0]                head_valid,
    input logic        [NUM_CHANNELS-1:0]                port_take,
    input logic        [    MG_LANES-1:0]                in_lane_valid_s1,
    input mg_lane_t    [    MG_LANES-1:0]                in_lane_s1
);

  // REFERENCE QUEUES
  // Each port keeps its own copy of the chunks it handed over and not yet picked, so the
  // buffers must give them back in order, unchanged and without a gap.
  localparam int StayMax = 1024;

  host_chunk_t [NUM_CHANNELS-1:0][Depth-1:0] queue_q;
  int unsigned pushed_at_q[NUM_CHANNELS][Depth];
  logic [NUM_CHANNELS-1:0][1:0] count_q;
  logic [NUM_CHANNELS-1:0] push;
  logic [NUM_CHANNELS-1:0] stay_long;
  int unsigned cycle_q;
  int unsigned stay_longest;

  assign push = cp_mg_chunk_valid & mg_cp_chunk_ready;

  always_comb begin
    for (int p = 0; p < NUM_CHANNELS; p++) begin
      stay_long[p] = count_q[p] != '0 && cycle_q - pushed_at_q[p][0] > StayMax;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      cycle_q <= 0;
      stay_longest <= 0;
    end else begin
      int unsigned longest;
      longest = stay_longest;
      cycle_q <= cycle_q + 1;
      for (int p = 0; p < NUM_CHANNELS; p++) begin
        logic [1:0] count;
        count = count_q[p];
        if (port_take[p] && count != '0) begin
          if (cycle_q - pushed_at_q[p][0] > longest) begin
            longest = cycle_q - pushed_at_q[p][0];
          end
          queue_q[p][0] <= queue_q[p][1];
          pushed_at_q[p][0] <= pushed_at_q[p][1];
          count = count - 1'b1;
        end
        if (push[p] && int'(count) < Depth) begin
          queue_q[p][count[0]] <= cp_mg_chunk[p];
          pushed_at_q[p][count[0]] <= cycle_q;
          count = count + 1'b1;
        end
        count_q[p] <= count;
      end
      stay_longest <= longest;
    end
  end

  final begin
    $display("cnmp_host_mg_in_chk: longest stay in an input buffer %0d cycles", stay_longest);
  end

  for (genvar p = 0; p < NUM_CHANNELS; p++) begin : g_port
    a_buffer_room :
    assert property (@(posedge clk) disable iff (!rst_n) push[p] |-> count_q[p] < 2'(Depth));

    a_buffer_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_q[p] == 2'(entry_valid_q[p][0]) + 2'(entry_valid_q[p][1]));

    a_head_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid_q[p] != '0 |-> head_valid[p] && entry_valid_q[p][head_idx_q[p]]);

    a_stay_bound :
    assert property (@(posedge clk) disable iff (!rst_n) !stay_long[p])
    else $error("port %0d: buffered chunk not taken for %0d cycles", p, StayMax);

    a_take_head :
    assert property (@(posedge clk) disable iff (!rst_n) port_take[p] |-> head_valid[p]);

    a_head_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) head_valid[p] |-> head[p] == mg_in_chunk(
        mg_in_keep(queue_q[p][0])
    ));

    a_head_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[p] |->
        head_bank[p] == MG_BANK_W'(head[p].hdr.merge_slot) + MG_BANK_W'(head[p].hdr.chunk));

    a_take_to_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_take[p] |=> in_lane_valid_s1[p%MG_LANES] &&
        in_lane_s1[p%MG_LANES].chunk == $past(
        head[p]
    ) && in_lane_s1[p%MG_LANES].bank == $past(
        head_bank[p]
    ));

    // A full buffer drops ready, and the port must see it again once the head moves on.
    a_ready_after_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_take[p] && cp_mg_chunk_valid[p] |=> !cp_mg_chunk_valid[p] || mg_cp_chunk_ready[p]);

    c_buffer_full_take :
    cover property (@(posedge clk) disable iff (!rst_n) entry_valid_q[p] == '1 && port_take[p]);
  end

  // LANES
  logic [MG_LANES-1:0][MG_PORTS_PER_LANE-1:0] lane_take;

  always_comb begin
    for (int l = 0; l < MG_LANES; l++) begin
      for (int k = 0; k < MG_PORTS_PER_LANE; k++) begin
        lane_take[l][k] = port_take[l+MG_LANES*k];
      end
    end
  end

  for (genvar l = 0; l < MG_LANES; l++) begin : g_lane
    a_one_take_per_lane :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lane_take[l]));
  end

endmodule
