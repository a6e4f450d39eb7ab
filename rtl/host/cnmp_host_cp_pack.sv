// Instruction packet assembly for one rank of a channel.
module cnmp_host_cp_pack
  import cnmp_pkg::*;
  import cnmp_host_cp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic link_flush, // link went down, the open packet is dropped

    // CHANNEL QUEUE
    input  logic        in_entry_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The rank bit has already steered the entry here.
    input  host_entry_t in_entry,
    // verilator lint_on UNUSEDSIGNAL
    output logic        pack_entry_ready,

    // SLOT TABLE
    output logic                    pack_open_valid,
    output logic      [RSLOT_W-1:0] pack_open_slot,
    output slot_tag_t               pack_open_tag,

    // SEND
    output logic    pack_pkt_valid,
    output packet_t pack_pkt,
    input  logic    pack_pkt_take,

    // STATE
    output logic pack_open_q
);

  localparam int Words = PAYLOAD_W / FP32_W;

  logic fifo_in_valid;
  logic fifo_in_ready;
  packet_t fifo_in_data;
  // verilator lint_off UNUSEDSIGNAL
  // Room is taken from in_ready.
  logic [$clog2(CP_PKT_DEPTH+1)-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  pkt_hdr_t hdr_q;
  logic [PAYLOAD_W-1:0] payload_q;
  logic [COUNT_W-1:0] count_q;

  logic accept;
  logic is_row;
  logic is_end;
  logic is_close;
  logic starts;
  pkt_hdr_t entry_hdr;
  pkt_hdr_t base_hdr;
  logic [PAYLOAD_W-1:0] base_payload;
  logic [COUNT_W-1:0] base_count;
  logic [PAYLOAD_W-1:0] row_payload;
  logic [COUNT_W-1:0] row_count;
  pkt_hdr_t close_hdr;

  // ENTRY DECODE
  assign pack_entry_ready = fifo_in_ready;
  assign accept = in_entry_valid && fifo_in_ready;
  assign is_row = in_entry.kind == ENTRY_ROW;
  assign is_end = in_entry.kind == ENTRY_END;
  assign is_close = in_entry.kind == ENTRY_CLOSE;
  assign starts = is_row && in_entry.pkt_first;

  always_comb begin
    entry_hdr = '0;
    entry_hdr.pkt_type = PKT_INSTR;
    entry_hdr.tenant = in_entry.tenant;
    entry_hdr.rank_slot = in_entry.rank_slot;
    entry_hdr.merge_slot = in_entry.merge_slot;
    entry_hdr.gen = in_entry.gen;
    entry_hdr.table_id = in_entry.table_id;
    entry_hdr.weighted = in_entry.weighted;
    entry_hdr.det = in_entry.det;
    entry_hdr.first = in_entry.bag_first;
  end

  // ENTRY INSERT
  assign base_hdr = starts ? entry_hdr : hdr_q;
  assign base_payload = starts ? '0 : payload_q;
  assign base_count = starts ? '0 : count_q;

  // A weighted entry takes two words, local row below weight.
  always_comb begin
    row_payload = base_payload;
    for (int w = 0; w < Words; w++) begin
      if (base_hdr.weighted) begin
        if (COUNT_W'(w / 2) == base_count) begin
          row_payload[FP32_W*w+:FP32_W] = (w % 2 == 0) ? in_entry.local_row : in_entry.weight;
        end
      end else if (COUNT_W'(w) == base_count) begin
        row_payload[FP32_W*w+:FP32_W] = in_entry.local_row;
      end
    end
  end

  assign row_count = base_count + COUNT_W'(1);

  always_comb begin
    close_hdr = base_hdr;
    close_hdr.last = in_entry.bag_last;
    close_hdr.abort_bag = in_entry.abort_bag;
  end

  // CLOSE
  always_comb begin
    fifo_in_valid = 1'b0;
    fifo_in_data = '{hdr: close_hdr, payload: row_payload};
    fifo_in_data.hdr.count = row_count;
    if (in_entry_valid) begin
      case (in_entry.kind)
        ENTRY_ROW: fifo_in_valid = in_entry.pkt_last;
        ENTRY_CLOSE: begin
          fifo_in_valid = pack_open_q;
          fifo_in_data = '{hdr: close_hdr, payload: payload_q};
          fifo_in_data.hdr.count = count_q;
        end
        ENTRY_END: begin
          fifo_in_valid = 1'b1;
          fifo_in_data = '{hdr: entry_hdr, payload: '0};
          fifo_in_data.hdr.last = 1'b1;
          fifo_in_data.hdr.abort_bag = in_entry.abort_bag;
        end
        default:   fifo_in_valid = 1'b0;
      endcase
    end
  end

  // OPEN PACKET
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_open_q <= 1'b0;
    end else if (link_flush) begin
      pack_open_q <= 1'b0;
    end else if (accept) begin
      if (is_row) begin
        pack_open_q <= !in_entry.pkt_last;
      end else if (is_close) begin
        pack_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && is_row && !in_entry.pkt_last) begin
      hdr_q <= base_hdr;
      payload_q <= row_payload;
      count_q <= row_count;
    end
  end

  // SLOT OPEN
  assign pack_open_valid = accept && in_entry.bag_first && (starts || is_end);
  assign pack_open_slot = in_entry.rank_slot;
  assign pack_open_tag = '{
          tenant: in_entry.tenant,
          merge_slot: in_entry.merge_slot,
          gen: in_entry.gen,
          table_id: in_entry.table_id,
          det: in_entry.det
      };

  // PACKET QUEUE
  cnmp_fifo_flop #(
      .WIDTH($bits(packet_t)),
      .DEPTH(CP_PKT_DEPTH)
  ) u_pkt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid && accept),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(pack_pkt_valid),
      .out_ready(pack_pkt_take),
      .out_data (pack_pkt),
      .out_count(fifo_count)
  );

endmodule
