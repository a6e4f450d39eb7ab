// RAM wrapper unit test on the ASAP7 macro tiling and macro models.
module tb_ram_asap7;

  tb_ram u_tb ();

endmodule
