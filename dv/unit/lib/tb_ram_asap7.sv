// RAM wrapper unit test on the ASAP7 macro tiling and macro models.

// PROBES
bind cnmp_ram_1rw tb_ram_shape_report #(
    .KIND ("1rw"),
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_shape_report ();
bind cnmp_ram_1r1w tb_ram_shape_report #(
    .KIND ("1r1w"),
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_shape_report ();
bind fakeram7_256x256 tb_ram_macro_report #(.MACRO("fakeram7_256x256")) u_macro_report ();
bind fakeram7_64x256 tb_ram_macro_report #(.MACRO("fakeram7_64x256")) u_macro_report ();
bind fakeram_256x128 tb_ram_macro_report #(.MACRO("fakeram_256x128")) u_macro_report ();
bind fakeram_256x64 tb_ram_macro_report #(.MACRO("fakeram_256x64")) u_macro_report ();
bind fakeram7_256x32 tb_ram_macro_report #(.MACRO("fakeram7_256x32")) u_macro_report ();
bind fakeram7_2048x39 tb_ram_macro_report #(.MACRO("fakeram7_2048x39")) u_macro_report ();
bind fakeram7_128x64 tb_ram_macro_report #(.MACRO("fakeram7_128x64")) u_macro_report ();
bind fakeregfile_128x64 tb_ram_macro_report #(.MACRO("fakeregfile_128x64")) u_macro_report ();
bind fakeregfile_64x64 tb_ram_macro_report #(.MACRO("fakeregfile_64x64")) u_macro_report ();
bind fakeregfile_32x46 tb_ram_macro_report #(.MACRO("fakeregfile_32x46")) u_macro_report ();

module tb_ram_asap7;

  tb_ram u_tb ();

  // TILING REPORT
  final begin
    foreach (tb_ram_tiling_pkg::ram_shape[scope]) begin
      if (tb_ram_tiling_pkg::ram_macros.exists(scope)) begin
        $display("tiling %s: %0d x %s", tb_ram_tiling_pkg::ram_shape[scope],
                 tb_ram_tiling_pkg::ram_macros[scope], tb_ram_tiling_pkg::ram_macro[scope]);
      end else begin
        $display("tiling %s: flops", tb_ram_tiling_pkg::ram_shape[scope]);
      end
    end
  end

endmodule
