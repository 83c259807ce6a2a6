// Two interferers in one subband test

class adp_twotone extends adp_converge;
  localparam real TONE_LOW = 0.4e6;
  localparam real TONE_SPACING = 1.8e6;

  virtual function string name();
    return "adp_twotone";
  endfunction

  // Put two CW interferers 1.8 MHz apart in subband 0, where every user's band covers them.
  // The spacing is a multiple of 450 kHz, so a snapshot taken at a fixed interval would see
  // the two as one.
  virtual function void add_interferers();
    void'(add_cw(cw_u, cw_v, interferer_rms, TONE_LOW));
    void'(add_cw(wideband_u, wideband_v, interferer_rms, TONE_LOW + TONE_SPACING));
    dln_report::note($sformatf(
                     "adp_twotone: CW at %0.2f MHz from (%0.2f, %0.2f) and %0.2f MHz from (%0.2f, %0.2f)",
                     TONE_LOW / 1.0e6,
                     cw_u,
                     cw_v,
                     (TONE_LOW + TONE_SPACING) / 1.0e6,
                     wideband_u,
                     wideband_v
                     ));
  endfunction
endclass

`DLN_TEST(adp_twotone)
