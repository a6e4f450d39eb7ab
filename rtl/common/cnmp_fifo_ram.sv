// Show-ahead FIFO in a two-port RAM with a two-entry output buffer.
module cnmp_fifo_ram #(
    parameter  int WIDTH,
    parameter  int DEPTH,
    localparam int PtrWidth   = $clog2(DEPTH),
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic [CountWidth-1:0] out_count
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);
  localparam int BufferDepth = 2;
  localparam int BufferCountWidth = 2;

  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] ram_count_q;
  logic [PtrWidth-1:0] ram_write_ptr_q;
  logic [PtrWidth-1:0] ram_read_ptr_q;
  logic ram_read_valid_q;  // read issued last cycle, word on ram_rdata
  logic [WIDTH-1:0] ram_rdata;
  logic [WIDTH-1:0] buffer_q[BufferDepth];
  logic [BufferCountWidth-1:0] buffer_count_q;

  logic push;
  logic pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [BufferCountWidth-1:0] buffer_kept;
  logic [BufferCountWidth:0] buffer_room_needed;
  logic [WIDTH-1:0] buffer_first_new;
  logic [BufferCountWidth-1:0] buffer_count_next;
  logic buffer_enable;
  logic [WIDTH-1:0] buffer_next[BufferDepth];

  // HANDSHAKE
  assign in_ready = (count_q != FullCount);
  assign out_valid = (buffer_count_q != '0);
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign out_data = buffer_q[0];
  assign out_count = count_q;

  // ROUTING
  // Entries left in the buffer after the pop, plus the word landing from the RAM.
  assign buffer_kept = buffer_count_q - BufferCountWidth'(pop);
  assign buffer_room_needed = {1'b0, buffer_kept} + (BufferCountWidth + 1)'(ram_read_valid_q) + 1'b1;

  // A push skips the RAM only when the RAM holds nothing older, so order is kept.
  assign bypass = push && (ram_count_q == '0) && (buffer_room_needed <= (BufferCountWidth + 1)'(BufferDepth));
  assign ram_write = push && !bypass;
  assign ram_read = (ram_count_q != '0) && (buffer_room_needed <= (BufferCountWidth + 1)'(BufferDepth));

  // RAM
  cnmp_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk      (clk),
      .in_re    (ram_read),
      .in_raddr (ram_read_ptr_q),
      .out_rdata(ram_rdata),
      .in_we    (ram_write),
      .in_waddr (ram_write_ptr_q),
      .in_wdata (in_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_write_ptr_q <= '0;
    end else if (ram_write) begin
      ram_write_ptr_q <= (ram_write_ptr_q == LastPtr) ? '0 : ram_write_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_ptr_q <= '0;
    end else if (ram_read) begin
      ram_read_ptr_q <= (ram_read_ptr_q == LastPtr) ? '0 : ram_read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_count_q <= '0;
    end else if (ram_write != ram_read) begin
      ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_read_valid_q <= 1'b0;
    end else begin
      ram_read_valid_q <= ram_read;
    end
  end

  // OUTPUT BUFFER
  // The landing RAM word is older than a bypassed push, so it takes the lower slot.
  assign buffer_first_new = ram_read_valid_q ? ram_rdata : in_data;
  assign buffer_count_next = buffer_kept + BufferCountWidth'(ram_read_valid_q) + BufferCountWidth'(bypass);
  assign buffer_enable = pop || ram_read_valid_q || bypass;

  always_comb begin
    buffer_next[0] = buffer_q[0];
    buffer_next[1] = buffer_q[1];
    if (buffer_kept == 2'd2) begin
      buffer_next[0] = buffer_q[0];
      buffer_next[1] = buffer_q[1];
    end else if (buffer_kept == 2'd1) begin
      buffer_next[0] = pop ? buffer_q[1] : buffer_q[0];
      buffer_next[1] = buffer_first_new;
    end else begin
      buffer_next[0] = buffer_first_new;
      buffer_next[1] = in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_enable) begin
      buffer_q[0] <= buffer_next[0];
      buffer_q[1] <= buffer_next[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_count_q <= '0;
    end else if (buffer_enable) begin
      buffer_count_q <= buffer_count_next;
    end
  end

  // OCCUPANCY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

endmodule
