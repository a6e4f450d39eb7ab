module cnmp_tb_rank_port_chk
  import cnmp_pkg::*;
  import cnmp_tb_pkg::*;
  import cnmp_tb_rank_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_rank_pkt_wr_valid,
    input pkt_hdr_t ctl_rank_pkt_wr_hdr,
    input logic ctl_rank_pkt_rd_valid,
    input pkt_rd_req_t ctl_rank_pkt_rd_req,
    input logic rank_ctl_pkt_rsp_valid,
    input rsp_hdr_t rank_ctl_pkt_rsp_hdr,
    input logic [PAYLOAD_W-1:0] rank_ctl_pkt_rsp_payload
);

  pkt_rd_req_t request_q[$];
  longint unsigned request_edge_q[$];
  longint unsigned edges;
  int unsigned outstanding;  // reads without a response after this edge
  int unsigned oldest_age;  // edges since the oldest of them was sampled

  // RESPONSE ORDER AND QUOTA
  function automatic void check_response(pkt_rd_req_t req);
    rsp_hdr_t hdr = rank_ctl_pkt_rsp_hdr;
    if (req.kind == RD_STATUS) begin
      status_t st = status_t'(rank_ctl_pkt_rsp_payload);
      a_status_in_order :
      assert (hdr.rsp_type == RSP_STATUS)
      else tb_fail($sformatf("status read answered with rsp_type %0d", hdr.rsp_type));
      for (int t = 0; t < NUM_TENANTS; t++) begin
        int unsigned open_slots = 0;
        for (int s = 0; s < RANK_SLOTS; s++) if (!st.slot_free[s] && slot_owned[s] && slot_owner[s] == t) open_slots++;
        a_quota :
        assert (open_slots <= model.tenant_cfg[t].slot_quota)
        else tb_fail($sformatf("tenant %0d holds %0d slots, quota %0d", t, open_slots, model.tenant_cfg[t].slot_quota));
      end
    end else begin
      a_chunk_in_order :
      assert ((hdr.rsp_type == RSP_CHUNK && hdr.rank_slot == req.rank_slot && hdr.chunk == req.chunk) ||
              (hdr.rsp_type == RSP_EMPTY && hdr.rank_slot == req.rank_slot))
      else
        tb_fail($sformatf("chunk read slot %0d chunk %0d answered with rsp_type %0d slot %0d chunk %0d",
                          req.rank_slot, req.chunk, hdr.rsp_type, hdr.rank_slot, hdr.chunk));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q.delete();
      request_edge_q.delete();
      outstanding = 0;
      oldest_age = 0;
    end else begin
      edges++;
      if (rank_ctl_pkt_rsp_valid && request_q.size() != 0) begin
        check_response(request_q.pop_front());
        void'(request_edge_q.pop_front());
      end
      if (ctl_rank_pkt_rd_valid) begin
        request_q.push_back(ctl_rank_pkt_rd_req);
        request_edge_q.push_back(edges);
      end
      outstanding = request_q.size();
      oldest_age = outstanding == 0 ? 0 : 32'(edges - request_edge_q[0]);
    end
  end

  // HANDSHAKES
  a_response_has_read :
  assert property (@(posedge clk) disable iff (!rst_n) rank_ctl_pkt_rsp_valid |-> outstanding != 0)
  else tb_fail("packet response without an outstanding read");

  a_response_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding != 0 |-> oldest_age < PKT_RD_LATENCY_MAX)
  else tb_fail($sformatf("read outstanding for more than %0d cycles", PKT_RD_LATENCY_MAX));

  a_reads_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctl_rank_pkt_rd_valid |-> outstanding < PKT_RD_OUTSTANDING ||
                   (outstanding == PKT_RD_OUTSTANDING && rank_ctl_pkt_rsp_valid))
  else tb_fail("controller has more than eight reads in flight");

  a_instruction_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ctl_rank_pkt_wr_valid && ctl_rank_pkt_wr_hdr.pkt_type == PKT_INSTR |->
                   ctl_rank_pkt_wr_hdr.count <= (ctl_rank_pkt_wr_hdr.weighted ? WEIGHTED_ENTRIES : PLAIN_ENTRIES) &&
                   (ctl_rank_pkt_wr_hdr.count != 0 || ctl_rank_pkt_wr_hdr.last))
  else tb_fail("controller wrote a malformed instruction packet");

endmodule
