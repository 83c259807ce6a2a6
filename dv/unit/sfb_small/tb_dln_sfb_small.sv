// Synthesis bank unit testbench, small build

module tb_dln_sfb_small #(
    parameter int unsigned N_USER = 2
);

  tb_dln_sfb #(.N_USER(N_USER)) u_tb ();

endmodule
