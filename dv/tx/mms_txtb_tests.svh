// Tests of the transmit testbench: frames, rates, preemption, hold, errors and verify

// Preemption active at once, with verification disabled
task automatic preempt_on(int add_frag = 0);
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN | CTRL_VERIFY_DIS | (32'(add_frag) << 4));
  wait_cycles(8);
endtask

task automatic test_smoke();
  send(new_frame(EXP, 64));
  send(new_frame(PRE, 200));
  send(new_frame(EXP, 30));
  send(new_frame(PRE, 61));
  wait_sent();
  preempt_on();
  send(new_frame(PRE, 600));
  wait_cycles(40);
  send(new_frame(EXP, 80));
  send_random(EXP, 4, 1, 300);
  send_random(PRE, 4, 1, 1518);
endtask

// Random frames on both classes with gaps between and inside frames
task automatic test_random();
  int frames = 300;
  void'($value$plusargs("frames=%d", frames));
  partner_verify_mean = 3000;
  partner_delay_max   = 2000;
  set_ctrl(CTRL_TX_EN | CTRL_PRE_EN | (32'(rnd_range(0, 3)) << 4));
  reg_write(R_VERIFY_TIME, 5000);
  reg_write(R_START_WORDS, {19'd0, 5'd16, 3'd0, 5'd4});
  u_exp_src.gap_percent = 60;
  u_exp_src.gap_max = 600;
  u_pre_src.gap_percent = 30;
  u_pre_src.gap_max = 100;
  u_exp_src.inside_percent = 2;
  u_exp_src.inside_max = 2;
  u_pre_src.inside_percent = 2;
  u_pre_src.inside_max = 2;
  for (int i = 0; i < frames; i++) begin
    if (chance(35)) send(new_frame(EXP, random_length(1, 1518)));
    else send(new_frame(PRE, random_length(1, 1518)));
    if (u_pre_src.pending.size() > 8 || u_exp_src.pending.size() > 8)
      while (u_pre_src.pending.size() > 2 && u_exp_src.pending.size() > 2) wait_cycles(50);
  end
endtask

task automatic run_test(input string name);
  case (name)
    "smoke":  test_smoke();
    "random": test_random();
    default:  run_gate_test(name);
  endcase
endtask
