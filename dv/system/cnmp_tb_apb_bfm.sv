module cnmp_tb_apb_bfm
  import cnmp_pkg::*;
  import cnmp_tb_pkg::*;
(
    input logic clk,
    output logic s_apb_psel,
    output logic s_apb_penable,
    output logic s_apb_pwrite,
    output logic [APB_ADDR_W-1:0] s_apb_paddr,
    output logic [APB_DATA_W-1:0] s_apb_pwdata,
    output logic [APB_DATA_W/8-1:0] s_apb_pstrb,
    output logic [2:0] s_apb_pprot,
    input logic [APB_DATA_W-1:0] s_apb_prdata,
    input logic s_apb_pready,
    input logic s_apb_pslverr
);

  localparam int WAIT_LIMIT = 1000;

  bit busy;
  bit last_error;  // pslverr of the last transfer
  bit random_pprot;  // drive a random pprot, which the slave must ignore
  int unsigned transfers;
  int unsigned errors;  // transfers answered with pslverr
  int unsigned wait_states;

  initial begin
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;
  end

  task automatic transfer(input bit write_access, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                          input logic [APB_DATA_W/8-1:0] strobe = '1);
    int unsigned waited = 0;
    while (busy) @(posedge clk);
    busy = 1;

    // Setup phase
    @(posedge clk);
    s_apb_psel <= 1'b1;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= write_access;
    s_apb_paddr <= addr;
    s_apb_pwdata <= write_access ? wdata : '0;
    s_apb_pstrb <= write_access ? strobe : '0;
    s_apb_pprot <= random_pprot ? 3'($urandom) : 3'b000;

    // Access phase, held until pready
    @(posedge clk);
    s_apb_penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        tb_fail($sformatf("apb %s %h: no pready in %0d cycles", write_access ? "write" : "read", addr,
                          WAIT_LIMIT));
        break;
      end
    end while (!s_apb_pready);
    rdata = s_apb_prdata;
    last_error = s_apb_pslverr;
    if (s_apb_pslverr) errors++;
    if (waited > 1) wait_states += waited - 1;
    s_apb_psel <= 1'b0;
    s_apb_penable <= 1'b0;
    s_apb_pwrite <= 1'b0;
    transfers++;
    busy = 0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, unused);
  endtask

  // Writes only the bytes whose strobe is set.
  task automatic write_strobed(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                               input logic [APB_DATA_W/8-1:0] strobe);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, addr, data, unused, strobe);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    transfer(1'b0, addr, '0, data);
  endtask

endmodule
