// Channel queue of the splitter, up to four pushes and one pop per cycle.
module cnmp_host_sp_queue
  import cnmp_pkg::*;
  import cnmp_host_sp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  sp_push_t    [      SP_LANES-1:0] in_push,
    output logic        [SP_QUEUE_CNT_W-1:0] out_free,
    output logic                             out_valid,
    output host_entry_t                      out_entry,
    input  logic                             out_ready
);

  localparam int PtrWidth = $clog2(SP_QUEUE_DEPTH);

  host_entry_t [SP_QUEUE_DEPTH-1:0] entry_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [SP_QUEUE_CNT_W-1:0] count_q;
  logic [SP_QUEUE_CNT_W-1:0] push_count;
  logic pop;

  // HANDSHAKE
  always_comb begin
    push_count = '0;
    for (int l = 0; l < SP_LANES; l++) begin
      push_count = push_count + SP_QUEUE_CNT_W'(in_push[l].valid);
    end
  end

  assign out_valid = (count_q != '0);
  assign out_entry = entry_q[read_ptr_q];
  assign pop = out_valid && out_ready;
  assign out_free = SP_QUEUE_CNT_W'(SP_QUEUE_DEPTH) - count_q;

  // STORAGE
  always_ff @(posedge clk) begin
    for (int l = 0; l < SP_LANES; l++) begin
      if (in_push[l].valid) begin
        entry_q[write_ptr_q+PtrWidth'(in_push[l].offset)] <= in_push[l].entry;
      end
    end
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_count != '0) begin
        write_ptr_q <= write_ptr_q + PtrWidth'(push_count);
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (push_count != '0 || pop) begin
        count_q <= count_q + push_count - SP_QUEUE_CNT_W'(pop);
      end
    end
  end

endmodule
