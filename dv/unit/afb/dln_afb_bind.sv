// Analysis filter bank checker binding

bind dln_afb dln_afb_chk u_afb_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ingress_afb_side(ingress_afb_side),
    .afb_comb_side   (afb_comb_side),
    .hist_keep_p2    (hist_keep_p2)
);
