  // Tests for cover points the main tests leave out, included in class lth_tests

  // Reads STATUS with only the given source unmasked and checks it and irq
  // against the model, then clears the status bits.
  task automatic status_irq_check(int source);
    reg_write(ADDR_IRQ_MASK, 32'(1 << source));
    check_stats();
    reg_write(ADDR_STATUS, 32'h1F);
    reg_write(ADDR_IRQ_MASK, 32'h0);
  endtask

  //--------------------------------------------------------------------------
  // Long gaps, and gaps after two beats in a row
  task automatic test_cover_gaps();
    cfg_t c;
    link_snr_db = 18.0;
    c = cfg_link(0, link_snr_db);
    start_link(c);
    send_beats(tx.frame_beats);

    // a gap of over 60 cycles comes out of the 10% tail of lth_gaps
    gaps.probability = 0.6;
    gaps.max_length = 10;
    for (int f = 0; f < 4; f++) begin
      c.joint = f % 2;
      start_link(c);
      send_beats(3 * tx.frame_beats);
    end
    gaps.probability = 0.0;
    finish_frame();
    check_stats();
  endtask

  //--------------------------------------------------------------------------
  // Pilot spacings of 16, 64 and 256 symbols, then pilots denser than the
  // corrector takes, which set PILOT_DENSE
  task automatic test_cover_pilots();
    cfg_t c;
    int spacings[3];
    spacings = '{16, 64, 256};
    link_snr_db = 18.0;
    c = cfg_link(0, link_snr_db);
    tx.frame_beats = (LANES >= 64) ? 8 : 16;
    foreach (spacings[k]) begin
      tx.pilot_spacing = spacings[k];
      c.vote = 1 + k;
      start_link(c);
      send_beats(3 * tx.frame_beats);
      laser.inject_quarter_turn(1);
      send_beats(3 * tx.frame_beats);
      finish_frame();
      check_stats();
    end

    // nine or more pilots of one polarization in a beat
    tx.pilot_spacing = (LANES >= 16) ? 1 : 0;
    if (tx.pilot_spacing == 0) fail_text("dense pilots need LANES of 16 or more");
    start_link(c);
    send_beats(2 * tx.frame_beats);
    finish_frame();
    status_irq_check(4);
    tx.pilot_spacing = (LANES >= 32) ? LANES / 2 : 32;
  endtask

  //--------------------------------------------------------------------------
  // Quarter-turn slips of +1, +2 and -1 with the SLIP interrupt unmasked
  task automatic test_cover_slips();
    cfg_t c;
    int turns[3];
    turns = '{1, 2, -1};
    link_snr_db = 19.0;
    c = cfg_link(0, link_snr_db);
    c.vote = 2;
    start_link(c);
    send_beats(2 * tx.frame_beats);
    foreach (turns[k]) begin
      laser.inject_quarter_turn(turns[k]);
      send_beats(3 * tx.frame_beats);
      finish_frame();
      status_irq_check(0);
    end
  endtask

  //--------------------------------------------------------------------------
  // Tracker clamp (TRK_SAT) and loss of lock (TRK_UNLOCK)
  task automatic test_cover_tracker();
    cfg_t c;
    logic [31:0] status;
    if (!HAS_TRACKER) fail_text("tracker test needs a build with HAS_TRACKER");
    link_snr_db = 24.0;
    laser.set_linewidth(0.0);
    c = cfg_link(0, link_snr_db);
    c.trk_en = 1;
    c.ki = KI_MIN + 1;
    c.kp = KP_MIN + 2;
    c.lock_thr = 30000;

    // Lock on a clean carrier over two lock blocks of 256 measured slopes,
    // then turning the loop off drops the lock
    laser.set_offset_a24(0.0);
    start_link(c, 1'b1);
    send_beats(lth_pkg::TRK_DELAY + 2 * 256);
    c.trk_en = 0;
    start_link(c);
    send_beats(2 * tx.frame_beats);
    finish_frame();
    reg_read(ADDR_STATUS, status);
    if (!status[2]) fail_text("TRK_UNLOCK not set after the loop was turned off in lock");
    status_irq_check(2);
    c.trk_en = 1;

    // W preloaded at either end with the carrier beyond it clamps the loop
    for (int side = 0; side < 2; side++) begin
      c.preload = side ? -32768 : 32767;
      laser.set_offset_a24(side ? -40000.0 : 40000.0);
      start_link(c, 1'b1);
      send_beats(6 * tx.frame_beats);
      finish_frame();
      status_irq_check(1);
    end
    laser.set_offset_a24(0.0);
  endtask

  //--------------------------------------------------------------------------
  // One configuration field changed per commit, each taken at a frame start
  task automatic test_cover_fields();
    cfg_t c;
    link_snr_db = 18.0;
    c = cfg_link(0, link_snr_db);
    start_link(c);
    send_beats(tx.frame_beats);
    for (int field = 0; field < 14; field++) begin
      case (field)
        0: c.modulation = 2;
        1: c.joint = 1;
        2: c.trk_en = HAS_TRACKER;
        3: c.n1 = NMAX1 - 2;
        4: c.n2 = HAS_ML ? 3 : c.n2;
        5: c.spacing = c.spacing + 32;
        6: c.rshift = 4;
        7: c.ki = KI_MIN + 3;
        8: c.kp = KP_MIN;
        9: c.preload = -200;
        10: c.lock_thr = 25000;
        11: c.vote = 3;
        12: c.weight[5] = c.weight[5] + 1;
        default: c.pilot_seq[9] = (c.pilot_seq[9] + 1) % 4;
      endcase
      start_link(c, field == 9 && HAS_TRACKER);
      send_beats(2 * tx.frame_beats);
    end
    finish_frame();
    check_stats();
  endtask
