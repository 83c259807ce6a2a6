// Strong user convergence test

class adp_strong_user extends adp_converge;
  // Raise every user from about 11 dB to about 27 dB in band at its beam
  localparam real USER_GAIN_DB = 16.0;

  virtual function string name();
    return "adp_strong_user";
  endfunction

  virtual function void configure();
    user_rms = user_rms * 10.0 ** (USER_GAIN_DB / 20.0);
    dln_report::note($sformatf(
                     "adp_strong_user: users at %0.1f rms, %0.1f dB above the other adaptive tests",
                     user_rms,
                     USER_GAIN_DB
                     ));
  endfunction
endclass

`DLN_TEST(adp_strong_user)
