  // Coverage closure tests, included in lth_eq_tests

  // Full-scale noise with every step shift at 0: the phase step alone, tap
  // updates by the whole correlation, then the tracker's gradient step, so
  // that J, its step, the norm error, the back-rotated errors and the taps clamp
  task automatic test_cover_saturation();
    cfg_t c;
    c = cfg_reset();
    c.period = U;
    c.mon_block = 3;
    c.mu_h = 0;
    c.mu_j = 0;
    c.mu_p = 0;
    reg_write(ADDR_IRQ_MASK, 4'hF);

    c.adapt = 4;
    write_cfg(c);
    commit();
    queue_random(U / 2, 512);
    c.adapt = 1;
    write_cfg(c);
    commit();
    queue_random(2 * U + 8, 512);
    settle();
    read_state();
    checks++;
    if ((model_reg(12) & 1) == 0) fail_text("TAP_SAT was not provoked");

    c.adapt = 2;
    for (int i = 0; i < 64; i++) begin
      c.ring[i] = (i % 2 == 0) ? 32'hF_FFFF : 0;
    end
    write_cfg(c);
    commit();
    queue_random(3 * U, 512);
    settle();
    read_state();
    checks++;
    if ((model_reg(12) & 8) == 0) fail_text("J_SAT was not provoked");

    // J_SAT cleared alone, then every source
    reg_write(ADDR_STICKY, 32'h0000_0008);
    read_state(0);
    reg_write(ADDR_STICKY, 32'h0000_000F);
    reg_write(ADDR_IRQ_MASK, 4'h0);
    read_state(0);
  endtask

  // Working taps read back to back while period ends change them. The test
  // follows the model's tap and accepts the value before or after the change
  // that is on its way, because the block changes the taps when the period's
  // last beat reaches the engine, a few cycles after the model does.
  task automatic test_cover_tap_change();
    cfg_t c;
    int filter;
    int index;
    int now_re;
    int now_im;
    int before_re;
    int before_im;
    int changes;
    int reads;
    plant_static(0, 0.3, 20.0, int'(seed));
    c = cfg_link(0, 0);
    c.mu_h = 6;
    write_cfg(c);
    commit();
    run_plant(U);

    for (int round = 0; round < 4; round++) begin
      // The tap is followed from a state in which no change is on its way
      settle();
      filter = $urandom_range(3);
      index = C + $urandom_range(2) - 1;
      reg_write(ADDR_TAP_SEL, {19'd0, 1'b0, 2'd0, 2'(filter), 2'd0, 6'(index)});
      lth_eq_model_tap(0, filter, index, now_re, now_im);
      before_re = now_re;
      before_im = now_im;
      queue_plant(2 * U);
      while (stim_q.size() > 0) begin
        int id;
        int re;
        int im;
        bit imag;
        logic [31:0] data;
        imag = 1'($urandom);
        id = apb_post(0, imag ? ADDR_TAP_IM : ADDR_TAP_RE, 0);
        while (apb_done_id < id) begin
          @(posedge clk);
          lth_eq_model_tap(0, filter, index, re, im);
          if (re != now_re || im != now_im) begin
            before_re = now_re;
            before_im = now_im;
            now_re = re;
            now_im = im;
            changes++;
          end
        end
        data = apb_rdata[id];
        apb_rdata.delete(id);
        apb_err.delete(id);
        reads++;
        if (imag && data != 32'(now_im) && data != 32'(before_im))
          report_register_fail($sformatf("tap_im[%0d][%0d]", filter, index), now_im, int'(data));
        if (!imag && data != 32'(now_re) && data != 32'(before_re))
          report_register_fail($sformatf("tap_re[%0d][%0d]", filter, index), now_re, int'(data));
      end
    end
    checks += reads;
    if (changes < 4) fail_text($sformatf("only %0d tap changes seen by %0d reads", changes, reads));
    settle();
    read_state();
  endtask

  // Reset while a commit with INIT waits for its first beat: nothing of it survives
  task automatic test_cover_reset_pending();
    cfg_t c;
    int taken;
    queue_random(U / 2, 512);
    drain();
    c = cfg_link(1, 0);
    write_cfg(c);
    commit(1);
    expect_read(ADDR_STATUS, 3);
    taken = commits_taken;
    reset_dut(3);
    expect_read(ADDR_CTRL, 0);
    expect_read(ADDR_STATUS, 0);
    expect_read(ADDR_ADAPT, 0);
    expect_read(ADDR_PERIOD, 1024);
    queue_random(2 * U + 8, 512);
    settle();
    read_state();
    checks++;
    if (commits_taken != taken) fail_text("a commit requested before reset was taken after it");
  endtask

  task automatic run_cover_test(output bit found);
    found = 1;
    case (test_name)
      "cover_saturation": test_cover_saturation();
      "cover_tap_change": test_cover_tap_change();
      "cover_reset_pending": test_cover_reset_pending();
      default: found = 0;
    endcase
  endtask
