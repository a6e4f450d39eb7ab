// Counts one macro against the wrapper that placed it.
module tb_ram_macro_report #(
    parameter string MACRO
) ();

  initial begin
    string scope = tb_ram_tiling_pkg::scope_before($sformatf("%m"), ".g_macros.");
    tb_ram_tiling_pkg::ram_macro[scope] = MACRO;
    if (tb_ram_tiling_pkg::ram_macros.exists(scope)) begin
      tb_ram_tiling_pkg::ram_macros[scope]++;
    end else begin
      tb_ram_tiling_pkg::ram_macros[scope] = 1;
    end
  end

endmodule
