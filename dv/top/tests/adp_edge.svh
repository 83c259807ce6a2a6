// Subband edge interferer test

class adp_edge extends adp_converge;
  virtual function string name();
    return "adp_edge";
  endfunction

  // Put the CW halfway between subbands 3 and 4, where both carry it
  virtual function void configure();
    cw_freq = 3.5 * 14.4e6;
  endfunction
endclass

`DLN_TEST(adp_edge)
