// Sequencer and register block test, sensor build

module tb_csr;

  tb_ctl #(.SENSOR_BUILD(1'b1)) u_test ();

endmodule
