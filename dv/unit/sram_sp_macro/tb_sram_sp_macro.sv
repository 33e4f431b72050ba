// RAM wrapper test on macro models

module tb_sram_sp_macro;

  tb_sram_sp u_test ();

endmodule
