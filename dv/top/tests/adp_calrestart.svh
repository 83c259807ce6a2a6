// Calibration restart test

class adp_calrestart extends adp_mask;
  localparam real MIN_DEGREES = 5.0;
  localparam real MAX_DEGREES = 20.0;

  virtual function string name();
    return "adp_calrestart";
  endfunction

  // Turn every element's phase by 5 to 20 degrees either way, at unit magnitude
  virtual task change_array();
    bit [31:0] words[MAX_ELEM];
    int fd = $fopen("adp_cal.txt", "w");
    foreach (words[e]) begin
      real degrees = MIN_DEGREES + (MAX_DEGREES - MIN_DEGREES) * env.rng.uniform();
      real phase;
      if (env.rng.chance(50)) degrees = -degrees;
      phase = degrees * dln_scene_pkg::PI / 180.0;
      words[e] = (e < env.n_elem) ? weight_q14($cos(phase), $sin(phase)) : UNITY_Q14;
      $fwrite(fd, "%h\n", words[e]);
    end
    $fclose(fd);
    env.load_cal(words);
    change_time = env.commit_time(1024);
    env.commit_ok(32'd1 << TGT_CAL, change_time, 8'd2);
    meta("cal_time", change_time);
  endtask
endclass

`DLN_TEST(adp_calrestart)
