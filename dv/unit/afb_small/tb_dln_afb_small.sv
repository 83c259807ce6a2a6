// Analysis filter bank unit testbench, small build

module tb_dln_afb_small #(
    parameter int unsigned N_ELEM = 8
);

  tb_dln_afb #(.N_ELEM(N_ELEM)) u_tb ();

endmodule
