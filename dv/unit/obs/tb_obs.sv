module tb_obs #(
    parameter int unsigned CAPTURE_LEN = 1024,
    parameter int unsigned SEED = 1
);

  import hmp_pkg::*;

  localparam int unsigned WORDS = CAPTURE_LEN / 2;
  localparam int unsigned HISTORY = 16384;
  localparam int unsigned UNITS = 4;
  localparam int unsigned ALIGN = 0;
  localparam int unsigned GRAM = 1;
  localparam int unsigned SOLVE = 2;
  localparam int unsigned BUILD = 3;
  localparam int unsigned ANSWER_DONE = 0;
  localparam int unsigned ANSWER_REJECT = 1;
  localparam int unsigned ANSWER_NEVER = 2;
  localparam int unsigned RUN_LIMIT = 200000;
  localparam logic [63:0] ALIGN_MARK = 64'h1234_5678_9ABC_DEF0;
  // A phase unit must acknowledge an abort within 64 cycles, the cycle in which the abort rises
  // included, so the latest acknowledge comes 63 cycles after it.
  localparam int unsigned ACK_DELAY_LIMIT = 63;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // the unit leaves reset one cycle after its rst_n rises
  logic unit_rst_n = 1'b0;
  always @(posedge clk) unit_rst_n <= rst_n;

  // interfaces around the unit
  hmp_iq_if ref_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_adapt_cfg_if cfg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  `include "hmp_seq_phase_ifs.svh"

  // capture ram ports
  hmp_ram_port_if align_ref_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_ram_port_if align_obs_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_ram_port_if gram_ref_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_ram_port_if gram_obs_ram (
      .clk  (clk),
      .rst_n(rst_n)
  );
  hmp_win_if cap_win (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [LANES*OBS_IQ_WIDTH-1:0] obs_data;
  logic obs_valid;
  logic tdd_tx_on;

  hmp_obs #(
      .CAPTURE_LEN(CAPTURE_LEN)
  ) u_obs (
      .clk(clk),
      .rst_n(rst_n),
      .obs_data(obs_data),
      .obs_valid(obs_valid),
      .tdd_tx_on(tdd_tx_on),
      .ref_in(ref_in),
      .cfg(cfg),
      .align_phase(align_phase),
      .gram_phase(gram_phase),
      .solve_phase(solve_phase),
      .build_phase(build_phase),
      .align_ref_ram(align_ref_ram),
      .align_obs_ram(align_obs_ram),
      .gram_ref_ram(gram_ref_ram),
      .gram_obs_ram(gram_obs_ram),
      .cap_win(cap_win)
  );

  // test state
  int errors = 0;
  longint cycle = 0;
  int unsigned random_state = SEED;

  // stimulus controls
  logic ref_on = 1'b1;
  logic obs_on = 1'b1;
  int obs_amplitude = 3000;
  int obs_offset = 0;
  int sat_every = 0;

  // stand-in unit behaviour
  int unsigned answer[UNITS];
  int unsigned latency[UNITS];
  reject_e answer_reason[UNITS];
  int unsigned ack_delay[UNITS];
  int unsigned swap_delay;

  // events seen by the monitor
  int starts[UNITS];
  int aborts_seen[UNITS];
  int grants;
  int swaps;
  int restarts;
  int done_events;
  int reject_events;
  int capture_starts;
  longint capture_cycle;
  int data_errors;
  int gram_reads;

  function automatic int unsigned next_random();
    random_state = random_state * 1664525 + 1013904223;
    return random_state >> 8;
  endfunction

  function automatic int signed_random(int amplitude);
    return int'(next_random() % (2 * amplitude + 1)) - amplitude;
  endfunction

  task automatic fail(string message);
    errors++;
    $display("error at cycle %0d: %s", cycle, message);
  endtask

  // stream stimulus, driven between clock edges
  int sample_count = 0;
  always @(negedge clk) begin
    logic [LANES*OBS_IQ_WIDTH-1:0] pair;
    ref_in.valid <= ref_on;
    ref_in.mark  <= 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      ref_in.data[lane].i <= 16'(signed_random(20000));
      ref_in.data[lane].q <= 16'(signed_random(20000));
      for (int part = 0; part < 2; part++) begin
        int value;
        value = signed_random(obs_amplitude) + obs_offset;
        sample_count++;
        if (sat_every != 0 && sample_count % sat_every == 0) begin
          value = (next_random() % 2 == 0) ? 8191 : -8192;
        end
        if (value > 8191) value = 8191;
        if (value < -8192) value = -8192;
        pair[(2*lane+part)*OBS_WIDTH+:OBS_WIDTH] = OBS_WIDTH'(value);
      end
    end
    obs_data  <= pair;
    obs_valid <= obs_on;
  end

  // stream history for the reference model
  logic [HISTORY-1:0][CAP_DATA_WIDTH-1:0] ref_history;
  logic [HISTORY-1:0][LANES*OBS_IQ_WIDTH-1:0] obs_history;

  // capture model, written from the specification
  longint dc_model[2];
  longint dc_frozen[2];
  logic model_running = 1'b0;
  int model_span = 0;
  int half_delay;

  function automatic int obs_part(logic [LANES*OBS_IQ_WIDTH-1:0] pair, int lane, int part);
    return int'($signed(pair[(2*lane+part)*OBS_WIDTH+:OBS_WIDTH]));
  endfunction

  function automatic int stored_obs(longint at, int lane, int part);
    longint rounded;
    int value;
    rounded = (dc_frozen[part] + 32768) >>> 16;
    value   = obs_part(obs_history[at%HISTORY], lane, part) - int'(rounded);
    if (value > 8191) value = 8191;
    if (value < -8191) value = -8191;
    return value;
  endfunction

  function automatic logic [CAP_DATA_WIDTH-1:0] expected_obs_word(int word);
    logic [CAP_DATA_WIDTH-1:0] data;
    longint at;
    at = capture_cycle + half_delay + word;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        data[lane*32+part*16+:16] = 16'(stored_obs(at, lane, part));
      end
    end
    return data;
  endfunction

  function automatic logic [CAP_DATA_WIDTH-1:0] expected_ref_word(int word);
    return ref_history[(capture_cycle+word)%HISTORY];
  endfunction

  always @(posedge clk) begin
    if (unit_rst_n) begin
      ref_history[cycle%HISTORY] <= ref_in.data;
      obs_history[cycle%HISTORY] <= obs_data;
      if (cfg.capture_start) begin
        capture_starts++;
        capture_cycle = cycle;
        half_delay = int'(cfg.obs_delay) / 2;
        dc_frozen = dc_model;
        model_running = 1'b1;
        model_span = 0;
      end
      if (model_running && cfg.phase != PHASE_CAPTURE && !cfg.capture_start) begin
        model_running = 1'b0;
      end
      if (!cfg.dc_enable) begin
        dc_model = '{0, 0};
      end else if (obs_valid && !model_running) begin
        for (int part = 0; part < 2; part++) begin
          longint mean;
          mean = longint'(obs_part(obs_data, 0, part) + obs_part(obs_data, 1, part)) <<< 15;
          dc_model[part] = dc_model[part] + ((mean - dc_model[part]) >>> cfg.dc_shift);
        end
      end
      if (model_running) begin
        if (!tdd_tx_on || !obs_valid || !ref_in.valid || model_span == half_delay + WORDS - 1) begin
          model_running = 1'b0;
        end
        model_span++;
      end
    end else begin
      dc_model = '{0, 0};
      model_running = 1'b0;
    end
  end

  // expected statistics of the last capture
  task automatic check_statistics();
    longint power_sum;
    longint peak;
    int saturated;
    power_sum = 0;
    peak = 0;
    saturated = 0;
    for (int word = 0; word < WORDS; word++) begin
      longint at;
      at = capture_cycle + half_delay + word;
      for (int lane = 0; lane < LANES; lane++) begin
        longint power;
        logic   sat;
        power = 0;
        sat   = 1'b0;
        for (int part = 0; part < 2; part++) begin
          int raw;
          int value;
          raw   = obs_part(obs_history[at%HISTORY], lane, part);
          value = stored_obs(at, lane, part);
          power += longint'(value) * value;
          if (raw == 8191 || raw <= -8191) sat = 1'b1;
        end
        power_sum += power;
        if (power > peak) peak = power;
        saturated += int'(sat);
      end
    end
    if (longint'(cfg.capture_power) != (power_sum >> $clog2(CAPTURE_LEN))) begin
      fail($sformatf(
           "capture power %0d, expected %0d", cfg.capture_power, power_sum >> $clog2(CAPTURE_LEN)));
    end
    if (longint'(cfg.capture_peak) != peak) begin
      fail($sformatf("capture peak %0d, expected %0d", cfg.capture_peak, peak));
    end
    if (int'(cfg.capture_sat) != saturated) begin
      fail($sformatf("capture saturation count %0d, expected %0d", cfg.capture_sat, saturated));
    end
  endtask

  // stand-in units
  phase_e unit_phase[UNITS];
  logic [UNITS-1:0] unit_running;
  logic [UNITS-1:0] unit_built;
  logic [UNITS-1:0] unit_granted;
  int unit_count[UNITS];
  int unit_abort_count[UNITS];
  logic [UNITS-1:0] unit_aborting;
  logic [UNITS-1:0] unit_done;
  logic [UNITS-1:0] unit_reject;
  logic [UNITS-1:0] unit_ack;
  logic swapped_q;
  logic [UNITS-1:0] start_seen;
  logic [UNITS-1:0] abort_seen;
  logic grant_seen;

  assign start_seen = {build_phase.start, solve_phase.start, gram_phase.start, align_phase.start};
  assign abort_seen = {build_phase.abort, solve_phase.abort, gram_phase.abort, align_phase.abort};
  assign grant_seen = build_phase.grant;

  assign align_phase.done = unit_done[ALIGN];
  assign gram_phase.done = unit_done[GRAM];
  assign solve_phase.done = unit_done[SOLVE];
  assign build_phase.done = unit_done[BUILD];
  assign align_phase.reject = unit_reject[ALIGN];
  assign gram_phase.reject = unit_reject[GRAM];
  assign solve_phase.reject = unit_reject[SOLVE];
  assign build_phase.reject = unit_reject[BUILD];
  assign align_phase.reason = unit_reject[ALIGN] ? answer_reason[ALIGN] : REJECT_NONE;
  assign gram_phase.reason = unit_reject[GRAM] ? answer_reason[GRAM] : REJECT_NONE;
  assign solve_phase.reason = unit_reject[SOLVE] ? answer_reason[SOLVE] : REJECT_NONE;
  assign build_phase.reason = unit_reject[BUILD] ? answer_reason[BUILD] : REJECT_NONE;
  assign align_phase.abort_ack = unit_ack[ALIGN];
  assign gram_phase.abort_ack = unit_ack[GRAM];
  assign solve_phase.abort_ack = unit_ack[SOLVE];
  assign build_phase.abort_ack = unit_ack[BUILD];
  assign align_phase.swapped = 1'b0;
  assign gram_phase.swapped = 1'b0;
  assign solve_phase.swapped = 1'b0;
  assign build_phase.swapped = swapped_q;

  initial begin
    unit_phase[ALIGN] = PHASE_ALIGN;
    unit_phase[GRAM]  = PHASE_ACCUM;
    unit_phase[SOLVE] = PHASE_SOLVE;
    unit_phase[BUILD] = PHASE_BUILD;
  end

  always @(posedge clk) begin
    unit_done <= '0;
    unit_reject <= '0;
    unit_ack <= '0;
    swapped_q <= 1'b0;
    if (!rst_n) begin
      unit_running <= '0;
      unit_built <= '0;
      unit_granted <= '0;
      unit_aborting <= '0;
    end else begin
      for (int unit = 0; unit < UNITS; unit++) begin
        if (start_seen[unit]) begin
          starts[unit]++;
          if (unit_running[unit]) fail($sformatf("unit %0d started while running", unit));
          if (cfg.phase != unit_phase[unit])
            fail($sformatf("unit %0d started in phase %0d", unit, cfg.phase));
          unit_running[unit] <= 1'b1;
          unit_count[unit]   <= 0;
        end else if (abort_seen[unit] && !unit_ack[unit]) begin
          int abort_cycles;
          abort_cycles = unit_aborting[unit] ? unit_abort_count[unit] + 1 : 1;
          if (!unit_aborting[unit]) aborts_seen[unit]++;
          unit_abort_count[unit] <= abort_cycles;

          // acknowledge ack_delay cycles after the abort rises
          if (abort_cycles >= int'(ack_delay[unit])) begin
            unit_ack[unit] <= 1'b1;
            unit_aborting[unit] <= 1'b0;
            unit_running[unit] <= 1'b0;
            unit_built[unit] <= 1'b0;
          end else begin
            unit_aborting[unit] <= 1'b1;
          end
        end else if (unit_aborting[unit]) begin
          fail($sformatf("abort of unit %0d dropped before its acknowledge", unit));
          unit_aborting[unit] <= 1'b0;
        end else if (unit_running[unit] && !unit_built[unit]) begin
          unit_count[unit] <= unit_count[unit] + 1;
          if (unit_count[unit] + 1 >= int'(latency[unit]) && answer[unit] != ANSWER_NEVER) begin
            if (answer[unit] == ANSWER_REJECT) begin
              unit_reject[unit]  <= 1'b1;
              unit_running[unit] <= 1'b0;
            end else begin
              unit_done[unit] <= 1'b1;
              if (unit == BUILD) begin
                unit_built[unit] <= 1'b1;
              end else begin
                unit_running[unit] <= 1'b0;
              end
            end
          end
        end
      end

      // build phase waits for the grant, then copies and answers swapped
      if (grant_seen) begin
        grants++;
        if (!unit_built[BUILD] || unit_granted[BUILD]) fail("grant without a passing build");
        unit_granted[BUILD] <= 1'b1;
        unit_count[BUILD]   <= 0;
      end else if (unit_granted[BUILD]) begin
        if (abort_seen[BUILD]) fail("abort after the grant");
        unit_count[BUILD] <= unit_count[BUILD] + 1;
        if (unit_count[BUILD] + 1 >= int'(swap_delay)) begin
          swapped_q <= 1'b1;
          swaps++;
          unit_granted[BUILD] <= 1'b0;
          unit_built[BUILD]   <= 1'b0;
          unit_running[BUILD] <= 1'b0;
        end
      end
    end
  end

  // alignment stand-in reads both captures and compares them with the model
  int align_step;
  logic [2:0] align_pending;
  int align_word[3];
  always @(posedge clk) begin
    if (!rst_n || !unit_running[ALIGN] || unit_aborting[ALIGN]) begin
      align_step <= 0;
      align_pending <= '0;
    end else begin
      align_pending <= {align_pending[1:0], align_step < int'(WORDS)};
      align_word[2] <= align_word[1];
      align_word[1] <= align_word[0];
      align_word[0] <= align_step;
      if (align_step == 0) begin
        check_statistics();
      end
      if (align_pending[1]) begin
        if (align_ref_ram.rdata != expected_ref_word(align_word[1])) begin
          data_errors++;
          if (data_errors < 5) fail($sformatf("reference word %0d differs", align_word[1]));
        end
        if (align_obs_ram.rdata != expected_obs_word(align_word[1])) begin
          data_errors++;
          if (data_errors < 5) begin
            fail($sformatf(
                 "observation word %0d is %h, expected %h",
                 align_word[1],
                 align_obs_ram.rdata,
                 expected_obs_word(
                     align_word[1]
                 )
                 ));
          end
        end
      end
      align_step <= align_step + 1;
    end
  end

  always_comb begin
    align_ref_ram.enable = unit_running[ALIGN] && !unit_aborting[ALIGN] && align_step < int'(WORDS);
    align_ref_ram.write = 1'b0;
    align_ref_ram.addr = CAP_ADDR_WIDTH'(align_step);
    align_ref_ram.wdata = '0;
    align_obs_ram.enable = align_ref_ram.enable;
    align_obs_ram.write = 1'b0;
    align_obs_ram.addr = align_ref_ram.addr;
    align_obs_ram.wdata = '0;
    // the last step writes word 0 in place, as the alignment does
    if (unit_running[ALIGN] && !unit_aborting[ALIGN] && align_step == int'(WORDS) + 3) begin
      align_obs_ram.enable = 1'b1;
      align_obs_ram.write  = 1'b1;
      align_obs_ram.addr   = '0;
      align_obs_ram.wdata  = ALIGN_MARK;
    end
  end

  // accumulation stand-in reads the first words back through its own ports
  int gram_step;
  always @(posedge clk) begin
    if (!rst_n || !unit_running[GRAM] || unit_aborting[GRAM]) begin
      gram_step <= 0;
    end else begin
      gram_step <= gram_step + 1;
      if (gram_step == 3) begin
        gram_reads++;
        if (gram_obs_ram.rdata != ALIGN_MARK) fail("accumulation does not see the aligned word 0");
        if (gram_ref_ram.rdata != expected_ref_word(0))
          fail("accumulation reads a wrong reference word");
      end
    end
  end

  always_comb begin
    gram_ref_ram.enable = unit_running[GRAM] && !unit_aborting[GRAM] && gram_step == 1;
    gram_ref_ram.write  = 1'b0;
    gram_ref_ram.addr   = '0;
    gram_ref_ram.wdata  = '0;
    gram_obs_ram.enable = gram_ref_ram.enable;
    gram_obs_ram.write  = 1'b0;
    gram_obs_ram.addr   = '0;
    gram_obs_ram.wdata  = '0;
  end

  // event monitor
  phase_e last_phase = PHASE_IDLE;
  longint phase_cycles[8];
  longint iteration_cycles;
  longint iteration_snapshot;
  longint ack_cycle;
  longint align_start_cycle;
  longint reject_cycle;
  always @(posedge clk) begin
    if (rst_n) begin
      if (cfg.restart) restarts++;
      if (cfg.adapt_done) done_events++;
      if (cfg.adapt_reject) begin
        reject_events++;
        reject_cycle = cycle;
      end
      if (|unit_ack) ack_cycle = cycle;
      if (align_phase.start) align_start_cycle = cycle;
      if (cfg.phase != PHASE_IDLE) begin
        phase_cycles[cfg.phase]++;
        iteration_cycles++;
        if (swapped_q) begin
          iteration_snapshot = iteration_cycles;
          iteration_cycles   = 0;
        end
      end else begin
        iteration_cycles = 0;
      end
      last_phase <= cfg.phase;
    end
  end

  // command and configuration drivers
  task automatic pulse_adapt(int iterations);
    @(negedge clk);
    cfg.iter_count  = 8'(iterations);
    cfg.adapt_start = 1'b1;
    @(negedge clk);
    cfg.adapt_start = 1'b0;
  endtask

  task automatic pulse_build();
    @(negedge clk);
    cfg.build_start = 1'b1;
    @(negedge clk);
    cfg.build_start = 1'b0;
  endtask

  task automatic pulse_abort();
    @(negedge clk);
    cfg.abort = 1'b1;
    @(negedge clk);
    cfg.abort = 1'b0;
  endtask

  task automatic wait_phase(phase_e phase, int limit);
    int waited;
    waited = 0;
    while (cfg.phase != phase && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (cfg.phase != phase) fail($sformatf("phase %0d not reached", phase));
  endtask

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    @(posedge clk);
    while ((cfg.adapt_busy || cfg.build_busy) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (cfg.adapt_busy || cfg.build_busy) fail("run did not end");
    repeat (2) @(posedge clk);
  endtask

  task automatic clear_events();
    for (int unit = 0; unit < UNITS; unit++) begin
      starts[unit] = 0;
      aborts_seen[unit] = 0;
    end
    grants = 0;
    swaps = 0;
    restarts = 0;
    done_events = 0;
    reject_events = 0;
    capture_starts = 0;
    data_errors = 0;
    gram_reads = 0;
  endtask

  task automatic default_units();
    for (int unit = 0; unit < UNITS; unit++) begin
      answer[unit] = ANSWER_DONE;
      latency[unit] = 20 + unit;
      answer_reason[unit] = REJECT_NONE;
      ack_delay[unit] = 1 + next_random() % ACK_DELAY_LIMIT;
    end
    latency[ALIGN] = WORDS + 8;
    latency[GRAM] = 10;
    swap_delay = 5;
  endtask

  task automatic expect_outcome(string name, int dones, int rejects, reject_e reason);
    if (done_events != dones || reject_events != rejects) begin
      fail($sformatf(
           "%s: %0d done and %0d reject events, expected %0d and %0d",
           name,
           done_events,
           reject_events,
           dones,
           rejects
           ));
    end
    if (cfg.reason != reason)
      fail($sformatf("%s: reason %0d, expected %0d", name, cfg.reason, reason));
    if (cfg.phase != PHASE_IDLE) fail($sformatf("%s: phase %0d after the run", name, cfg.phase));
  endtask

  // window read through the capture window port
  task automatic window_read(logic which, int sample, logic write, output logic [31:0] data,
                             output logic error);
    int waited;
    @(negedge clk);
    cap_win.req = 1'b1;
    cap_win.write = write;
    cap_win.addr = WIN_ADDR_WIDTH'({which, 12'(sample)});
    cap_win.wdata = 32'hDEAD_BEEF;
    waited = 0;
    @(posedge clk);
    while (!cap_win.ack && waited < 16) begin
      @(posedge clk);
      waited++;
    end
    if (!cap_win.ack) fail("capture window did not answer");
    data  = cap_win.rdata;
    error = cap_win.err;
    @(negedge clk);
    cap_win.req = 1'b0;
  endtask

  // tests
  task automatic test_reset_values();
    $display("test reset values");
    if (cfg.capture_power != '0)
      fail($sformatf("capture power %0d after reset", cfg.capture_power));
    if (cfg.capture_peak != '0) fail($sformatf("capture peak %0d after reset", cfg.capture_peak));
    if (cfg.capture_sat != '0)
      fail($sformatf("capture saturation count %0d after reset", cfg.capture_sat));
    if (cfg.phase != PHASE_IDLE || cfg.iteration != '0)
      fail($sformatf("phase %0d, iteration %0d after reset", cfg.phase, cfg.iteration));
  endtask

  task automatic test_run();
    longint sum;
    $display("test run");
    clear_events();
    default_units();
    cfg.obs_delay = 12'd10;
    cfg.settle = 20'd7;
    obs_offset = 700;
    for (int slot = 0; slot < 8; slot++) phase_cycles[slot] = 0;
    pulse_adapt(2);
    if (!cfg.adapt_busy) fail("ADAPT_BUSY not set after the start");
    wait_phase(PHASE_SWAP, RUN_LIMIT);
    wait_phase(PHASE_WAIT, RUN_LIMIT);
    if (cfg.iteration != 8'd1) fail("first iteration not counted");
    // the counts are recorded one clock after the phase changes
    @(posedge clk);
    @(negedge clk);
    if (longint'(cfg.cycles[6]) != iteration_snapshot) begin
      fail($sformatf("CYCLES_ITER %0d, measured %0d", cfg.cycles[6], iteration_snapshot));
    end
    sum = 0;
    for (int slot = 0; slot < 6; slot++) sum += cfg.cycles[slot];
    if (sum != cfg.cycles[6]) fail("phase cycles do not add up to the iteration");
    if (longint'(cfg.cycles[2]) != phase_cycles[PHASE_ALIGN])
      fail("CYCLES_ALIGN differs from the phase");
    if (longint'(cfg.cycles[5]) != phase_cycles[PHASE_BUILD] + phase_cycles[PHASE_SWAP]) begin
      fail("CYCLES_BUILD differs from the build and swap phases");
    end
    wait_idle(RUN_LIMIT);
    expect_outcome("run", 1, 0, REJECT_NONE);
    if (align_start_cycle != capture_cycle + half_delay + WORDS - 1 + 6) begin
      fail($sformatf(
           "alignment started %0d cycles after the last observation pair",
           align_start_cycle - (capture_cycle + half_delay + WORDS - 1)
           ));
    end
    if (cfg.iteration != 8'd2) fail("ITERATION is not 2");
    if (starts[ALIGN] != 2 || starts[GRAM] != 2 || starts[SOLVE] != 2 || starts[BUILD] != 2) begin
      fail("each phase must start once per iteration");
    end
    if (grants != 2 || swaps != 2) fail("one grant and one swap per iteration");
    if (capture_starts != 2 || restarts != 0) fail("two captures without restarts");
    if (gram_reads != 2) fail("accumulation did not read the captures");
    obs_offset = 0;
  endtask

  task automatic test_window();
    logic [31:0] data;
    logic error;
    $display("test window");
    for (int probe = 0; probe < 12; probe++) begin
      int sample;
      logic [63:0] word;
      sample = (probe < 4) ? probe : int'(next_random() % CAPTURE_LEN);
      window_read(1'b0, sample, 1'b0, data, error);
      word = expected_ref_word(sample / 2);
      if (error || data != word[(sample%2)*32+:32])
        fail($sformatf("reference window sample %0d", sample));
      window_read(1'b1, sample, 1'b0, data, error);
      word = (sample < 2) ? ALIGN_MARK : expected_obs_word(sample / 2);
      if (error || data != word[(sample%2)*32+:32])
        fail($sformatf("observation window sample %0d", sample));
    end
    window_read(1'b0, 5, 1'b1, data, error);
    if (!error) fail("capture window write must be refused");
  endtask

  task automatic test_restart();
    $display("test restart");
    clear_events();
    default_units();
    cfg.restart_limit = 8'd2;
    cfg.settle = 20'd3;
    pulse_adapt(1);
    for (int drop = 0; drop < 3; drop++) begin
      wait_phase(PHASE_CAPTURE, RUN_LIMIT);
      repeat (30 + drop * 40) @(posedge clk);
      @(negedge clk);
      if (drop == 1) obs_on = 1'b0;
      else tdd_tx_on = 1'b0;
      repeat (3) @(negedge clk);
      obs_on = 1'b1;
      tdd_tx_on = 1'b1;
    end
    wait_idle(RUN_LIMIT);
    expect_outcome("restart limit", 0, 1, REJECT_RESTART_LIMIT);
    if (restarts != 2) fail($sformatf("%0d restarts, expected 2", restarts));
    if (starts[ALIGN] != 0) fail("alignment started after a discarded capture");

    // one restart, then the capture completes
    clear_events();
    pulse_adapt(1);
    wait_phase(PHASE_CAPTURE, RUN_LIMIT);
    repeat (100) @(posedge clk);
    @(negedge clk);
    tdd_tx_on = 1'b0;
    @(negedge clk);
    tdd_tx_on = 1'b1;
    wait_idle(RUN_LIMIT);
    expect_outcome("one restart", 1, 0, REJECT_NONE);
    if (restarts != 1 || capture_starts != 2) fail("one restart and a second capture expected");
    cfg.restart_limit = 8'd4;
  endtask

  task automatic test_capture_rejects();
    $display("test capture rejects");
    clear_events();
    default_units();
    sat_every = 40;
    pulse_adapt(1);
    wait_idle(RUN_LIMIT);
    expect_outcome("saturated", 0, 1, REJECT_SATURATED);
    check_statistics();
    sat_every = 0;

    // let the dc estimate settle after the full-scale samples
    clear_events();
    obs_amplitude = 100;
    repeat (400) @(posedge clk);
    pulse_adapt(1);
    wait_idle(RUN_LIMIT);
    expect_outcome("silent", 0, 1, REJECT_SILENT);
    check_statistics();
    if (starts[ALIGN] != 0) fail("alignment started after a rejected capture");
    obs_amplitude = 3000;
  endtask

  // A disable of the dc estimate while no pair arrives must still clear it, so the next capture
  // starts from zero and not from the old offset.
  task automatic test_dc_restart();
    $display("test dc restart");
    clear_events();
    default_units();
    obs_amplitude = 100;
    obs_offset = 2000;
    repeat (300) @(negedge clk);
    obs_on = 1'b0;
    repeat (3) @(negedge clk);
    cfg.dc_enable = 1'b0;
    repeat (4) @(negedge clk);
    cfg.dc_enable = 1'b1;
    repeat (4) @(negedge clk);
    obs_offset = 0;
    obs_on = 1'b1;
    pulse_adapt(1);
    wait_idle(RUN_LIMIT);
    expect_outcome("dc restart", 0, 1, REJECT_SILENT);
    check_statistics();
    if (cfg.capture_peak > 28'(4 * 100 * 100)) begin
      fail($sformatf("capture peak %0d after the dc restart", cfg.capture_peak));
    end
    obs_amplitude = 3000;
  endtask

  task automatic test_unit_rejects();
    reject_e reasons[3] = '{REJECT_ALIGN_RANGE, REJECT_PIVOT, REJECT_GAIN_BOUND};
    int rejecting[3] = '{ALIGN, SOLVE, BUILD};
    $display("test unit rejects");
    for (int index = 0; index < 3; index++) begin
      clear_events();
      default_units();
      answer[rejecting[index]] = ANSWER_REJECT;
      answer_reason[rejecting[index]] = reasons[index];
      pulse_adapt(3);
      wait_idle(RUN_LIMIT);
      expect_outcome("unit reject", 0, 1, reasons[index]);
      for (int later = rejecting[index] + 1; later < UNITS; later++) begin
        if (starts[later] != 0) fail("a phase started after a reject");
      end
      if (grants != 0) fail("grant after a reject");
    end
  endtask

  task automatic test_aborts();
    phase_e phases[6] = '{
        PHASE_WAIT,
        PHASE_CAPTURE,
        PHASE_ALIGN,
        PHASE_ACCUM,
        PHASE_SOLVE,
        PHASE_BUILD
    };
    $display("test aborts");
    for (int index = 0; index < 6; index++) begin
      int unit;
      clear_events();
      default_units();
      for (int other = 0; other < UNITS; other++) answer[other] = ANSWER_NEVER;
      answer[ALIGN] = (index > 2) ? ANSWER_DONE : ANSWER_NEVER;
      answer[GRAM]  = (index > 3) ? ANSWER_DONE : ANSWER_NEVER;
      answer[SOLVE] = (index > 4) ? ANSWER_DONE : ANSWER_NEVER;
      // the earliest and the latest acknowledge, in turn
      if (index >= 2) ack_delay[index-2] = (index % 2 == 0) ? 1 : ACK_DELAY_LIMIT;
      // the wait case holds transmission off so the abort meets the wait
      if (index == 0) tdd_tx_on = 1'b0;
      pulse_adapt(1);
      wait_phase(phases[index], RUN_LIMIT);
      repeat (3) @(posedge clk);
      pulse_abort();
      tdd_tx_on = 1'b1;
      unit = index - 2;
      ack_cycle = 0;
      wait_idle(RUN_LIMIT);
      if (unit >= 0) begin
        if (aborts_seen[unit] != 1) fail($sformatf("abort did not reach unit %0d", unit));
        if (reject_cycle <= ack_cycle || ack_cycle == 0)
          fail("reject must follow the abort acknowledge");
      end
      expect_outcome("abort", 0, 1, REJECT_ABORTED);
      if (grants != 0) fail("grant after an abort");
    end

    // abort after the grant lets the swap finish
    clear_events();
    default_units();
    swap_delay = 30;
    pulse_adapt(3);
    wait_phase(PHASE_SWAP, RUN_LIMIT);
    repeat (2) @(posedge clk);
    pulse_abort();
    wait_idle(RUN_LIMIT);
    expect_outcome("abort after the grant", 0, 1, REJECT_ABORTED);
    if (swaps != 1 || cfg.iteration != 8'd1) fail("the granted iteration must be accepted");
    if (aborts_seen[BUILD] != 0) fail("abort raised after the grant");

    // abort with nothing running
    clear_events();
    pulse_abort();
    repeat (5) @(posedge clk);
    if (reject_events != 0 || cfg.phase != PHASE_IDLE) fail("abort while idle must have no effect");
  endtask

  task automatic test_guard();
    $display("test guard");
    clear_events();
    default_units();
    answer[GRAM] = ANSWER_NEVER;
    pulse_adapt(1);
    wait_phase(PHASE_ACCUM, RUN_LIMIT);
    repeat (4) @(posedge clk);
    @(negedge clk);
    cfg.guard_tripped = 1'b1;
    cfg.guard_unity   = 1'b0;
    wait_idle(RUN_LIMIT);
    expect_outcome("trip in accumulation", 0, 1, REJECT_GUARD);
    if (aborts_seen[GRAM] != 1) fail("a trip must abort the running phase");

    // a trip present at the start of the wait
    clear_events();
    pulse_adapt(1);
    wait_idle(100);
    expect_outcome("trip before the wait", 0, 1, REJECT_GUARD);
    cfg.guard_tripped = 1'b0;

    // unity low without a trip holds the wait
    clear_events();
    default_units();
    pulse_adapt(1);
    repeat (3000) @(posedge clk);
    if (capture_starts != 0 || cfg.phase != PHASE_WAIT) fail("capture started without unity gain");
    @(negedge clk);
    cfg.guard_unity = 1'b1;
    wait_idle(RUN_LIMIT);
    expect_outcome("unity", 1, 0, REJECT_NONE);

    // a trip after the grant rejects the next iteration
    clear_events();
    default_units();
    swap_delay = 20;
    pulse_adapt(2);
    wait_phase(PHASE_SWAP, RUN_LIMIT);
    @(negedge clk);
    cfg.guard_tripped = 1'b1;
    wait_idle(RUN_LIMIT);
    expect_outcome("trip after the grant", 0, 1, REJECT_GUARD);
    if (swaps != 1 || cfg.iteration != 8'd1) fail("the granted iteration must stay accepted");
    cfg.guard_tripped = 1'b0;
  endtask

  task automatic test_build();
    $display("test build");
    clear_events();
    default_units();
    cfg.vec_init = 1'b1;
    pulse_build();
    if (!cfg.build_busy || cfg.adapt_busy) fail("BUILD_BUSY expected");
    repeat (20) @(posedge clk);
    if (starts[BUILD] != 0) fail("build started during the vector initialization");
    if (cfg.phase != PHASE_IDLE || !cfg.build_busy)
      fail("a waiting build keeps the phase idle and BUILD_BUSY set");
    @(negedge clk);
    cfg.vec_init = 1'b0;
    cfg.guard_tripped = 1'b1;
    wait_idle(RUN_LIMIT);
    cfg.guard_tripped = 1'b0;
    if (done_events != 0 || reject_events != 0) fail("a passing build raises no adaptation event");
    if (starts[BUILD] != 1 || swaps != 1 || starts[ALIGN] != 0)
      fail("a build runs the build phase only");
    if (cfg.iteration != 8'd1) fail("a build leaves ITERATION unchanged");

    clear_events();
    answer[BUILD] = ANSWER_REJECT;
    answer_reason[BUILD] = REJECT_LUT_OVERFLOW;
    pulse_build();
    wait_idle(RUN_LIMIT);
    expect_outcome("failing build", 0, 1, REJECT_LUT_OVERFLOW);

    clear_events();
    answer[BUILD] = ANSWER_NEVER;
    pulse_build();
    repeat (10) @(posedge clk);
    pulse_abort();
    wait_idle(RUN_LIMIT);
    expect_outcome("aborted build", 0, 1, REJECT_ABORTED);
  endtask

  task automatic test_settle();
    longint held_from;
    $display("test settle");
    clear_events();
    default_units();
    cfg.settle = 20'd50;
    @(negedge clk);
    tdd_tx_on = 1'b0;
    pulse_adapt(1);
    repeat (10) @(negedge clk);
    tdd_tx_on = 1'b1;
    repeat (30) @(negedge clk);
    tdd_tx_on = 1'b0;
    @(negedge clk);
    tdd_tx_on = 1'b1;
    held_from = cycle;
    wait_phase(PHASE_ALIGN, RUN_LIMIT);
    if (capture_cycle != held_from + 51) begin
      fail($sformatf(
           "capture started %0d cycles after the conditions, expected 51", capture_cycle - held_from
           ));
    end
    wait_idle(RUN_LIMIT);
    expect_outcome("settle", 1, 0, REJECT_NONE);
    cfg.settle = 20'd7;
  endtask

  task automatic test_sequencer_corners();
    phase_e later[5] = '{PHASE_ALIGN, PHASE_ACCUM, PHASE_SOLVE, PHASE_BUILD, PHASE_SWAP};
    logic [SETTLE_WIDTH-1:0] settle_values[2] = '{20'd7, 20'd0};
    $display("test sequencer corners");

    // ADAPT and BUILD during the vector reset, with transmission off and ABORT there
    clear_events();
    default_units();
    @(negedge clk);
    cfg.vec_init = 1'b1;
    pulse_adapt(1);
    repeat (10) @(posedge clk);
    @(negedge clk);
    tdd_tx_on = 1'b0;
    @(negedge clk);
    tdd_tx_on = 1'b1;
    if (cfg.phase != PHASE_IDLE || !cfg.adapt_busy) fail("a run must wait in IDLE for the vectors");
    pulse_abort();
    wait_idle(100);
    expect_outcome("run aborted in the vector reset", 0, 1, REJECT_ABORTED);
    if (capture_starts != 0) fail("capture after an abort in the vector reset");

    clear_events();
    pulse_build();
    repeat (5) @(posedge clk);
    pulse_abort();
    wait_idle(100);
    expect_outcome("build aborted in the vector reset", 0, 1, REJECT_ABORTED);
    if (starts[BUILD] != 0) fail("build phase started after an abort in the vector reset");

    clear_events();
    pulse_adapt(1);
    repeat (20) @(posedge clk);
    @(negedge clk);
    cfg.vec_init = 1'b0;
    wait_idle(RUN_LIMIT);
    expect_outcome("run started in the vector reset", 1, 0, REJECT_NONE);
    if (capture_starts != 1 || swaps != 1) fail("one capture and one swap after the vector reset");

    // the settle time after the vector reset, with the conditions held from the first WAIT cycle
    foreach (settle_values[index]) begin
      clear_events();
      default_units();
      cfg.settle = settle_values[index];
      for (int slot = 0; slot < 8; slot++) phase_cycles[slot] = 0;
      @(negedge clk);
      cfg.vec_init = 1'b1;
      pulse_adapt(1);
      repeat (20) @(posedge clk);
      @(negedge clk);
      cfg.vec_init = 1'b0;
      wait_phase(PHASE_CAPTURE, int'(cfg.settle) + 8);
      if (cfg.phase != PHASE_CAPTURE) pulse_abort();
      wait_idle(RUN_LIMIT);
      expect_outcome("settle after the vector reset", 1, 0, REJECT_NONE);
      if (phase_cycles[PHASE_WAIT] != longint'(cfg.settle) + 1) begin
        fail($sformatf(
             "WAIT lasted %0d cycles after the vector reset at SETTLE %0d",
             phase_cycles[PHASE_WAIT],
             cfg.settle
             ));
      end
      if (cfg.cycles[0] != 32'(cfg.settle) + 1) begin
        fail($sformatf(
             "CYCLES_WAIT %0d after the vector reset at SETTLE %0d", cfg.cycles[0], cfg.settle));
      end
    end
    cfg.settle = 20'd7;

    // transmission off after the capture leaves the iteration running
    for (int index = 0; index < 5; index++) begin
      clear_events();
      default_units();
      latency[GRAM] = 30;
      latency[SOLVE] = 40;
      latency[BUILD] = 40;
      swap_delay = 20;
      pulse_adapt(1);
      wait_phase(later[index], RUN_LIMIT);
      @(negedge clk);
      tdd_tx_on = 1'b0;
      repeat (3) @(negedge clk);
      tdd_tx_on = 1'b1;
      wait_idle(RUN_LIMIT);
      expect_outcome("transmission off after the capture", 1, 0, REJECT_NONE);
      if (restarts != 0 || capture_starts != 1 || swaps != 1) begin
        fail($sformatf("transmission off in phase %0d changed the iteration", later[index]));
      end
    end

    // no valid pair on v after the settle time, then the conditions fail
    clear_events();
    default_units();
    @(negedge clk);
    ref_on = 1'b0;
    pulse_adapt(1);
    wait_phase(PHASE_CAPTURE, RUN_LIMIT);
    repeat (6) @(posedge clk);
    if (capture_starts != 0 || cfg.phase != PHASE_CAPTURE)
      fail("capture must wait for a valid pair");
    @(negedge clk);
    tdd_tx_on = 1'b0;
    repeat (2) @(negedge clk);
    if (cfg.phase != PHASE_WAIT)
      fail("conditions failing before the first pair must return to WAIT");
    tdd_tx_on = 1'b1;
    ref_on = 1'b1;
    wait_idle(RUN_LIMIT);
    expect_outcome("conditions failed before the first pair", 1, 0, REJECT_NONE);
    if (restarts != 0 || capture_starts != 1)
      fail("a return to WAIT before the first pair is no restart");

    // ABORT after the grant of a BUILD lets the swap finish
    clear_events();
    default_units();
    swap_delay = 30;
    pulse_build();
    wait_phase(PHASE_SWAP, RUN_LIMIT);
    repeat (2) @(posedge clk);
    pulse_abort();
    wait_idle(RUN_LIMIT);
    expect_outcome("build aborted after the grant", 0, 1, REJECT_ABORTED);
    if (swaps != 1) fail("the granted build must swap");

    // a run whose build overflows the LUT format
    clear_events();
    default_units();
    answer[BUILD] = ANSWER_REJECT;
    answer_reason[BUILD] = REJECT_LUT_OVERFLOW;
    pulse_adapt(2);
    wait_idle(RUN_LIMIT);
    expect_outcome("run rejected by its build", 0, 1, REJECT_LUT_OVERFLOW);
    if (grants != 0 || swaps != 0) fail("grant after a rejected build");
  endtask

  // Transmission off in one cycle from the last running cycle of a capture to the alignment
  // start. Only the running cycle discards, the drain cycles after it leave the capture alone.
  task automatic test_capture_drain();
    $display("test capture drain");
    for (int offset = 0; offset <= 6; offset++) begin
      longint last_running;
      clear_events();
      default_units();
      pulse_adapt(1);
      do @(negedge clk); while (capture_starts == 0);
      last_running = capture_cycle + half_delay + WORDS - 1;
      while (cycle < last_running + offset) @(negedge clk);
      tdd_tx_on = 1'b0;
      @(negedge clk);
      tdd_tx_on = 1'b1;
      wait_idle(RUN_LIMIT);
      expect_outcome("transmission off after the last pair", 1, 0, REJECT_NONE);
      if (offset == 0) begin
        if (restarts != 1 || capture_starts != 2)
          fail("transmission off in the last running cycle must restart the capture");
      end else begin
        if (restarts != 0 || capture_starts != 1) begin
          fail($sformatf(
               "transmission off %0d cycles after the last pair changed the capture", offset));
        end
        if (align_start_cycle != last_running + 6) begin
          fail($sformatf(
               "alignment started %0d cycles after the last pair", align_start_cycle - last_running
               ));
        end
      end
    end
  endtask

  // rst_n low in exactly one cycle, sampled at one edge
  task automatic short_reset();
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  task automatic expect_counts_cleared(string name);
    for (int slot = 0; slot < 7; slot++) begin
      if (cfg.cycles[slot] != '0)
        fail($sformatf("%s: cycle count %0d is %0d after reset", name, slot, cfg.cycles[slot]));
    end
    if (cfg.adapt_busy || cfg.build_busy) fail($sformatf("%s: busy after reset", name));
  endtask

  // One cycle of reset clears the sequencer and the capture, after a BUILD that set its
  // cycle count, in the middle of a capture, and in the settle time after a discard.
  task automatic test_short_reset();
    $display("test short reset");
    clear_events();
    default_units();
    pulse_build();
    wait_idle(RUN_LIMIT);
    if (cfg.cycles[5] == '0) fail("the BUILD left CYCLES_BUILD at zero");
    short_reset();
    expect_counts_cleared("reset after a BUILD");
    test_reset_values();

    clear_events();
    default_units();
    pulse_adapt(1);
    wait_phase(PHASE_CAPTURE, RUN_LIMIT);
    repeat (40) @(posedge clk);
    short_reset();
    expect_counts_cleared("reset in a capture");
    test_reset_values();

    clear_events();
    default_units();
    pulse_adapt(1);
    wait_phase(PHASE_CAPTURE, RUN_LIMIT);
    repeat (20) @(posedge clk);
    @(negedge clk);
    tdd_tx_on = 1'b0;
    @(negedge clk);
    tdd_tx_on = 1'b1;
    repeat (2) @(negedge clk);
    short_reset();
    expect_counts_cleared("reset after a discard");
    test_reset_values();

    // a whole run afterwards
    clear_events();
    default_units();
    pulse_adapt(1);
    wait_idle(RUN_LIMIT);
    expect_outcome("run after a short reset", 1, 0, REJECT_NONE);
    if (capture_starts != 1 || restarts != 0 || swaps != 1)
      fail("the run after a short reset must take one capture and one swap");
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cfg.adapt_start = 1'b0;
    cfg.build_start = 1'b0;
    cfg.abort = 1'b0;
    cfg.iter_count = 8'd1;
    cfg.mu = 16'h4000;
    cfg.obs_delay = '0;
    cfg.settle = 20'd7;
    cfg.restart_limit = 8'd4;
    cfg.lambda = 5'd14;
    cfg.pivot_log2 = 3'd2;
    cfg.gain_bound = 18'h8000;
    cfg.dc_shift = 5'd4;
    cfg.dc_enable = 1'b1;
    cfg.sat_limit = 16'd8;
    cfg.silent_limit = 28'h10000;
    cfg.guard_unity = 1'b1;
    cfg.guard_tripped = 1'b0;
    cfg.vec_init = 1'b1;
    cap_win.req = 1'b0;
    cap_win.write = 1'b0;
    cap_win.addr = '0;
    cap_win.wdata = '0;
    tdd_tx_on = 1'b1;
    default_units();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (50) @(negedge clk);
    cfg.vec_init = 1'b0;

    test_reset_values();
    test_run();
    test_window();
    test_restart();
    test_capture_rejects();
    test_dc_restart();
    test_unit_rejects();
    test_aborts();
    test_guard();
    test_build();
    test_settle();
    test_sequencer_corners();
    test_capture_drain();
    test_short_reset();

    if (errors == 0) begin
      $display("tb_obs CAPTURE_LEN=%0d: PASS", CAPTURE_LEN);
      $finish;
    end else begin
      $fatal(1, "tb_obs CAPTURE_LEN=%0d: %0d errors", CAPTURE_LEN, errors);
    end
  end

  // a hang is a failure
  initial begin
    #(64'd200_000_000);
    $fatal(1, "tb_obs: time-out");
  end

endmodule
