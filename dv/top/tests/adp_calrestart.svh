// Calibration restart test

class adp_calrestart extends adp_mask;
  localparam real PHASE_ERROR_DEGREES = 20.0;

  virtual function string name();
    return "adp_calrestart";
  endfunction

  // Give every element a phase error of up to 20 degrees, which the beam weights ignore
  virtual function void configure_scene();
    scene.draw_errors(0.3, PHASE_ERROR_DEGREES, 0.02);
  endfunction

  // Correct every element's phase error at unit magnitude, as a calibration run would
  virtual task change_array();
    bit [31:0] words[MAX_ELEM];
    int fd = $fopen("adp_cal.txt", "w");
    foreach (words[e]) begin
      real phase = (e < env.n_elem) ? -scene.phase_error[e] : 0.0;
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
