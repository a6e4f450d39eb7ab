// Records the port type and size of one wrapper.
module tb_ram_shape_report #(
    parameter string KIND,
    parameter int    WIDTH,
    parameter int    DEPTH
) ();

  initial begin
    string scope = tb_ram_tiling_pkg::scope_before($sformatf("%m"), ".u_shape_report");
    tb_ram_tiling_pkg::ram_shape[scope] = $sformatf("%s %0d x %0d", KIND, DEPTH, WIDTH);
  end

endmodule
