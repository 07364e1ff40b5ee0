// Random traffic through the tracker and four combiners, checked against the group-level reference.
module cfec_combiner_tb;
  import cfec_pkg::*;
  import cfec_front_reference_pkg::*;
  timeunit 1ns; timeprecision 1ps;

  localparam int PHASES = 6;
  localparam int SILENT_PHASES = 2;  // QPSK, then 16QAM
  localparam int SHORT_PHASES = 4;  // one core bad for one group, then short groups
  localparam int SHORT_GROUPS = 14;
  localparam int PHASE_CYCLES = N >= 128 ? 1500 : 4000;
  localparam int SILENT_CYCLES = N >= 128 ? 1500 : 3000;
  localparam int RESET_CYCLES = 3;
  localparam int SETTLE_CYCLES = 40;
  localparam longint WATCHDOG_CYCLES = PHASES * (PHASE_CYCLES + SETTLE_CYCLES + 20)
      + SILENT_PHASES * (SILENT_CYCLES + SETTLE_CYCLES + 20)
      + SHORT_PHASES * (SHORT_GROUPS * 16 + SETTLE_CYCLES + 20) + 1000;
  localparam int LATENCY = COMBINER_DEPTH;
  localparam int PORT_W = LANES * SAMPLE_W;

  logic                                    clk;
  logic                                    rst_n;
  logic                                    in_valid;
  logic  [CORES*PORT_W-1:0]                in_i;
  logic  [CORES*PORT_W-1:0]                in_q;
  logic                                    enh_strobe;
  logic  [       TRIBS-1:0][          7:0] enh_factor;
  logic  [       CORES-1:0]                core_fault;
  logic  [       CORES-1:0]                fault_entered;
  logic  [       TRIBS-1:0][         15:0] noise_var;
  logic                                    ber_sample_event;
  logic  [       TRIBS-1:0][          7:0] ber_margin_count;
  logic  [             7:0]                ber_sample_count;
  logic  [       CORES-1:0]                out_valid;
  logic  [       CORES-1:0]                out_erased;
  soft_t [       CORES-1:0][CORE_BITS-1:0] out_bits;

  cfec_cfg_if cfg ();
  cfec_quant_if quant[CORES] ();
  cfec_soft_if soft_word[CORES] ();

  // DESIGN
  cfec_tracker u_tracker (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (in_valid),
      .in_i            (in_i),
      .in_q            (in_q),
      .enh_strobe      (enh_strobe),
      .enh_factor      (enh_factor),
      .cfg             (cfg),
      .quant_0         (quant[0]),
      .quant_1         (quant[1]),
      .quant_2         (quant[2]),
      .quant_3         (quant[3]),
      .core_fault      (core_fault),
      .fault_entered   (fault_entered),
      .noise_var       (noise_var),
      .ber_sample_event(ber_sample_event),
      .ber_margin_count(ber_margin_count),
      .ber_sample_count(ber_sample_count)
  );

  for (genvar core = 0; core < CORES; core++) begin : g_core
    cfec_combiner u_combiner (
        .clk        (clk),
        .rst_n      (rst_n),
        .core_enable(cfg.core_enable[core]),
        .in_valid   (in_valid),
        .in_i       (in_i[core*PORT_W+:PORT_W]),
        .in_q       (in_q[core*PORT_W+:PORT_W]),
        .quant      (quant[core]),
        .cfg        (cfg),
        .soft_out   (soft_word[core])
    );

    assign out_valid[core]  = soft_word[core].valid;
    assign out_erased[core] = soft_word[core].erased;
    assign out_bits[core]   = soft_word[core].soft_bits;
  end

  initial begin
    clk = 1'b0;
    forever #1.25ns clk = !clk;
  end

  // STIMULUS STATE
  front_reference reference;
  longint         cycle;
  int             errors;
  int             words_checked;
  int             erased_checked;
  int             faults_entered;
  int             groups_checked;
  int             entered_seen       [CORES];
  int             entered_expected   [CORES];
  int             noise_sigma        [CORES];
  int             dead_until         [CORES];
  int             valid_since_strobe;
  int             group_target;
  int             factor             [TRIBS];
  int             sample_i           [CORES] [LANES];
  int             sample_q           [CORES] [LANES];
  int             erased_words       [CORES];
  int             valid_percent;
  bit             fixed_groups;
  int             bad_core;
  int             bad_group;
  int             short_groups;

  // WORD SHAPES
  // The silent phases give each core a shape per valid clock, near the edge
  // of a silent word. Every shape must reach the outputs with the core
  // enabled and not erased by its quantizer set, and silent words must also
  // meet a disabled core and a core that its set erases.
  typedef enum int {
    SHAPE_TRAFFIC,
    SHAPE_SILENT,        // every value within -7 to 7
    SHAPE_EDGE,          // silent but for one symbol value at +8 or -8
    SHAPE_IGNORED_LOUD,  // silent symbol lanes of 16QAM, the other lanes loud
    SHAPE_ONE_POL        // one polarization silent, the other traffic
  } shape_e;

  typedef enum int {
    SEEN_SILENT,
    SEEN_MINUS_SEVEN,
    SEEN_PLUS_EIGHT,
    SEEN_MINUS_EIGHT,
    SEEN_IGNORED_LOUD,
    SEEN_ONE_POL,
    SEEN_SET_ERASED,
    SEEN_DISABLED,
    SEEN_KINDS
  } seen_e;

  bit     silent_phase;
  shape_e shape         [CORES];
  int     edge_value    [CORES];
  bit     minus_seven   [CORES];
  int     silent_percent[CORES];
  int     seen          [    2] [SEEN_KINDS];

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int gaussian(int sigma);
    int total;
    total = 0;
    for (int term = 0; term < 12; term++) total += $urandom_range(1000);
    return (sigma * (total - 6000)) / 1000;
  endfunction

  function automatic int clip(int value);
    return value > 127 ? 127 : (value < -128 ? -128 : value);
  endfunction

  function automatic int point(bit qam);
    int levels[4] = '{-96, -32, 32, 96};
    if (!qam) return $urandom_range(1) ? 64 : -64;
    return levels[$urandom_range(3)];
  endfunction

  function automatic int quiet();
    if ($urandom_range(3) == 0) return $urandom_range(1) ? 7 : -7;
    return int'($urandom_range(14)) - 7;
  endfunction

  function automatic int loud();
    int pick;
    pick = $urandom_range(3);
    if (pick == 0) return $urandom_range(1) ? 8 : -8;
    if (pick == 1) return $urandom_range(1) ? 127 : -128;
    return $urandom_range(1) ? int'($urandom_range(8, 127)) : -int'($urandom_range(8, 128));
  endfunction

  function automatic bit symbol_lane(int lane, bit qam);
    return !qam || lane % LANES_PER_POL < LANES_PER_POL / 2;
  endfunction

  // Shape of one core's word over the traffic already in its lanes
  function automatic void shape_word(int core, bit qam);
    int pol;
    int lane;
    edge_value[core]  = 0;
    minus_seven[core] = 1'b0;
    if (shape[core] == SHAPE_TRAFFIC) return;

    pol = $urandom_range(POLS - 1);
    for (int index = 0; index < LANES; index++) begin
      if (shape[core] == SHAPE_ONE_POL && index / LANES_PER_POL != pol) continue;
      if (shape[core] == SHAPE_IGNORED_LOUD && !symbol_lane(index, qam)) begin
        sample_i[core][index] = loud();
        sample_q[core][index] = loud();
      end else begin
        sample_i[core][index] = quiet();
        sample_q[core][index] = quiet();
      end
    end

    lane = pol * LANES_PER_POL + $urandom_range((qam ? LANES_PER_POL / 2 : LANES_PER_POL) - 1);
    if (shape[core] == SHAPE_EDGE) begin
      edge_value[core] = $urandom_range(1) ? 8 : -8;
      if ($urandom_range(1)) sample_i[core][lane] = edge_value[core];
      else sample_q[core][lane] = edge_value[core];
    end else if (shape[core] == SHAPE_SILENT && $urandom_range(1)) begin
      sample_i[core][lane] = -7;
      minus_seven[core] = 1'b1;
    end
  endfunction

  // Shapes that reached the reference in this clock
  function automatic void note_shapes(bit qam);
    for (int core = 0; core < CORES; core++) begin
      word_record_t word;
      if (!cfg.core_enable[core]) begin
        if (front_reference::silent_word(qam, core, sample_i, sample_q)) seen[qam][SEEN_DISABLED]++;
        continue;
      end
      word = reference.expected[core][$];
      if (word.set_erase) begin
        if (word.silent) seen[qam][SEEN_SET_ERASED]++;
        continue;
      end
      case (shape[core])
        SHAPE_SILENT: begin
          if (word.silent) seen[qam][SEEN_SILENT]++;
          if (word.silent && minus_seven[core]) seen[qam][SEEN_MINUS_SEVEN]++;
        end
        SHAPE_EDGE: begin
          if (!word.silent && edge_value[core] > 0) seen[qam][SEEN_PLUS_EIGHT]++;
          if (!word.silent && edge_value[core] < 0) seen[qam][SEEN_MINUS_EIGHT]++;
        end
        SHAPE_IGNORED_LOUD: seen[qam][SEEN_IGNORED_LOUD]++;
        SHAPE_ONE_POL: if (!word.silent) seen[qam][SEEN_ONE_POL]++;
        default: ;
      endcase
    end
  endfunction

  // CHECKS
  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  task automatic check_outputs();
    for (int core = 0; core < CORES; core++) begin
      word_record_t word;
      if (!out_valid[core]) continue;
      if (reference.expected[core].size() == 0) begin
        fail($sformatf("core %0d delivered a word that the reference does not expect", core));
        continue;
      end
      word = reference.expected[core].pop_front();
      words_checked++;
      erased_checked += word.erased;
      erased_words[core] += word.erased;
      if (cycle - word.cycle != LATENCY) begin
        fail($sformatf(
             "core %0d word of cycle %0d came out after %0d clocks, expected %0d",
             core,
             word.cycle,
             cycle - word.cycle,
             LATENCY
             ));
      end
      if (out_erased[core] != word.erased || out_bits[core] != word.bits) begin
        fail($sformatf(
             "core %0d word of cycle %0d differs (erased %0b, expected %0b)",
             core,
             word.cycle,
             out_erased[core],
             word.erased
             ));
        for (int index = 0; index < CORE_BITS; index++) begin
          if (out_bits[core][index] != word.bits[index]) begin
            $display("  bit %0d: %03b, expected %03b", index, out_bits[core][index],
                     word.bits[index]);
            break;
          end
        end
      end
    end

    if (ber_sample_event) begin
      group_record_t record;
      if (reference.closed.size() == 0) begin
        fail($sformatf("BER counts of a group that the reference has not closed"));
      end else begin
        record = reference.closed.pop_front();
        groups_checked++;
        if (ber_sample_count != record.count) begin
          fail($sformatf("group sample count %0d, expected %0d", ber_sample_count, record.count));
        end
        for (int trib = 0; trib < TRIBS; trib++) begin
          if (ber_margin_count[trib] != record.margin[trib]) begin
            fail($sformatf(
                 "tributary %0d margin count %0d, expected %0d",
                 trib,
                 ber_margin_count[trib],
                 record.margin[trib]
                 ));
          end
        end
        for (int core = 0; core < CORES; core++) entered_expected[core] += record.entered[core];
        faults_entered += $countones(record.entered);
      end
    end

    for (int core = 0; core < CORES; core++) entered_seen[core] += fault_entered[core];
  endtask

  task automatic check_settled(int phase);
    for (int core = 0; core < CORES; core++) begin
      if (reference.expected[core].size() != 0) begin
        fail(
            $sformatf(
            "phase %0d: core %0d still owes %0d words", phase, core, reference.expected[core].size()
            ));
      end
      if (entered_seen[core] != entered_expected[core]) begin
        fail($sformatf(
             "phase %0d: core %0d entered fault %0d times, expected %0d",
             phase,
             core,
             entered_seen[core],
             entered_expected[core]
             ));
      end
      if (core_fault[core] != reference.fault[core]) begin
        fail($sformatf(
             "phase %0d: core %0d fault state %0b, expected %0b",
             phase,
             core,
             core_fault[core],
             reference.fault[core]
             ));
      end
    end
    for (int trib = 0; trib < TRIBS; trib++) begin
      if (longint'(noise_var[trib]) != reference.ewma[trib] >> 8) begin
        fail($sformatf(
             "phase %0d: tributary %0d noise variance %0d, expected %0d",
             phase,
             trib,
             noise_var[trib],
             reference.ewma[trib] >> 8
             ));
      end
    end
    if (reference.closed.size() != 0) begin
      fail($sformatf(
           "phase %0d: %0d closed groups were never reported", phase, reference.closed.size()));
    end
  endtask

  // TRAFFIC
  task automatic drive_clock(bit traffic, bit qam);
    bit valid;
    bit strobe;
    int group;
    valid  = traffic && $urandom_range(99) < valid_percent;
    strobe = 1'b0;
    if (valid) begin
      if (valid_since_strobe >= group_target) begin
        strobe = 1'b1;
        valid_since_strobe = 0;
        if (fixed_groups) begin
          group_target = reference.group_number > bad_group
              && reference.group_number <= bad_group + short_groups ? 5 : 16;
        end else begin
          case ($urandom_range(
              9
          ))
            0: group_target = $urandom_range(1, 15);
            1: group_target = $urandom_range(17, 22);
            2: group_target = $urandom_range(1, 3);
            3: group_target = $urandom_range(7, 8);
            default: group_target = 16;
          endcase
        end
      end
      valid_since_strobe++;
    end
    group = strobe ? reference.group_number : reference.group_number - 1;

    for (int trib = 0; trib < TRIBS; trib++) begin
      factor[trib] = $urandom_range(99) < 10 ? $urandom_range(20) : $urandom_range(24, 160);
      enh_factor[trib] = 8'(factor[trib]);
    end
    for (int core = 0; core < CORES; core++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (core == bad_core && group == bad_group) begin
          // Bad but never silent, so that only the quantizer set erases it
          sample_i[core][lane] = ($urandom_range(1) ? 16 : -16) + gaussian(1);
          sample_q[core][lane] = ($urandom_range(1) ? 16 : -16) + gaussian(1);
        end else if (cycle < dead_until[core]) begin
          sample_i[core][lane] = clip(gaussian(1));
          sample_q[core][lane] = clip(gaussian(1));
        end else if (qam && lane % LANES_PER_POL >= LANES_PER_POL / 2) begin
          sample_i[core][lane] = $urandom_range(255) - 128;
          sample_q[core][lane] = $urandom_range(255) - 128;
        end else begin
          sample_i[core][lane] = clip(point(qam) + gaussian(noise_sigma[core]));
          sample_q[core][lane] = clip(point(qam) + gaussian(noise_sigma[core]));
        end
      end

      shape[core] = SHAPE_TRAFFIC;
      if (silent_phase && $urandom_range(99) < silent_percent[core]) begin
        shape[core] = shape_e'($urandom_range(SHAPE_SILENT, SHAPE_ONE_POL));
      end
      shape_word(core, qam);

      for (int lane = 0; lane < LANES; lane++) begin
        in_i[(core*LANES+lane)*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(sample_i[core][lane]);
        in_q[(core*LANES+lane)*SAMPLE_W+:SAMPLE_W] = SAMPLE_W'(sample_q[core][lane]);
      end
    end

    in_valid   = valid;
    enh_strobe = valid ? strobe : $urandom_range(7) == 0;
    if (valid && rst_n) begin
      reference.take(cycle, strobe, factor, qam, cfg.core_enable, sample_i, sample_q);
      if (silent_phase) note_shapes(qam);
    end
  endtask

  task automatic start_phase(int phase);
    rst_n = 1'b0;
    reference.ewma_shift = $urandom_range(7);
    reference.ber_edge = $urandom_range(10, 60);
    reference.fault_level = phase % 2 == 0 ? 2048 : $urandom_range(300, 900);
    reference.fault_enter = $urandom_range(0, 5);
    reference.fault_exit = $urandom_range(1, 8);
    reference.reset();
    cfg.ewma_shift = 3'(reference.ewma_shift);
    cfg.ber_edge = 8'(reference.ber_edge);
    cfg.fault_level = 16'(reference.fault_level);
    cfg.fault_enter = 8'(reference.fault_enter);
    cfg.fault_exit = 8'(reference.fault_exit);
    cfg.core_enable = '1;
    valid_since_strobe = 0;
    group_target = 16;
    valid_percent = 85;
    fixed_groups = 1'b0;
    bad_core = -1;
    bad_group = -1;
    short_groups = 0;
    for (int core = 0; core < CORES; core++) begin
      noise_sigma[core] = $urandom_range(3, 14);
      dead_until[core] = 0;
      entered_seen[core] = 0;
      entered_expected[core] = 0;
      erased_words[core] = 0;
    end
  endtask

  // Cores silent in 5 to 95 percent of the valid clocks, so that some are
  // faulted and some never, with cores stopped and started at random
  task automatic silent_words_phase(int phase, bit qam);
    int shares[CORES] = '{5, 25, 60, 95};
    start_phase(phase);
    reference.fault_level = qam ? 512 : 2048;
    cfg.fault_level = 16'(reference.fault_level);
    cfg.modulation = qam ? MOD_16QAM : MOD_QPSK;
    for (int core = 0; core < CORES; core++) silent_percent[core] = shares[(core+phase)%CORES];
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      drive_clock(1'b1, qam);
    end

    silent_phase = 1'b1;
    for (int step = 0; step < SILENT_CYCLES; step++) begin
      @(negedge clk);
      check_outputs();
      rst_n = 1'b1;
      if ($urandom_range(249) == 0) cfg.core_enable[$urandom_range(CORES-1)] ^= 1'b1;
      drive_clock(1'b1, qam);
    end
    silent_phase = 1'b0;

    repeat (SETTLE_CYCLES) begin
      @(negedge clk);
      check_outputs();
      drive_clock(1'b0, qam);
    end
    check_settled(phase);
    for (int kind = 0; kind < SEEN_KINDS; kind++) begin
      seen_e which;
      which = seen_e'(kind);
      if (seen[qam][kind] == 0)
        fail($sformatf("silent phase %0d: no word of kind %s", phase, which.name()));
    end
    $display("silent phase %0d (%s): silent %0d, -7 %0d, +8 %0d, -8 %0d, ignored lanes loud %0d,",
             phase, qam ? "16QAM" : "QPSK", seen[qam][SEEN_SILENT], seen[qam][SEEN_MINUS_SEVEN],
             seen[qam][SEEN_PLUS_EIGHT], seen[qam][SEEN_MINUS_EIGHT], seen[qam][SEEN_IGNORED_LOUD]);
    $display("  one polarization %0d, erased by the set %0d, stopped %0d", seen[qam][SEEN_ONE_POL],
             seen[qam][SEEN_SET_ERASED], seen[qam][SEEN_DISABLED]);
  endtask

  // A core bad in one group only, with FAULT_EXIT at 1, is faulted after that
  // group and good again after the next. When the next group is short, the set
  // that skips it must still erase the core for a group.
  task automatic short_group_phase(int phase);
    start_phase(phase);
    reference.fault_level = 2048;
    reference.fault_enter = 1;
    reference.fault_exit = 1;
    cfg.fault_level = 16'd2048;
    cfg.fault_enter = 8'd1;
    cfg.fault_exit = 8'd1;
    cfg.modulation = MOD_QPSK;
    valid_percent = 100;
    fixed_groups = 1'b1;
    bad_core = $urandom_range(CORES - 1);
    bad_group = 4 + $urandom_range(2);
    short_groups = 1 + phase % 2;
    for (int core = 0; core < CORES; core++) noise_sigma[core] = 8;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      drive_clock(1'b1, 1'b0);
    end
    while (reference.group_number < SHORT_GROUPS) begin
      @(negedge clk);
      check_outputs();
      rst_n = 1'b1;
      drive_clock(1'b1, 1'b0);
    end
    repeat (SETTLE_CYCLES) begin
      @(negedge clk);
      check_outputs();
      drive_clock(1'b0, 1'b0);
    end
    check_settled(phase);
    if (erased_words[bad_core] < 16) begin
      fail($sformatf(
           "short-group phase %0d: core %0d bad in group %0d only, %0d words erased, expected a group",
           phase,
           bad_core,
           bad_group,
           erased_words[bad_core]
           ));
    end
    $display("short-group phase %0d: core %0d bad in group %0d, %0d short groups, %0d words erased",
             phase, bad_core, bad_group, short_groups, erased_words[bad_core]);
    bad_core = -1;
  endtask

  initial begin
    errors = 0;
    words_checked = 0;
    erased_checked = 0;
    faults_entered = 0;
    groups_checked = 0;
    cycle = 0;
    reference = new();
    rst_n = 1'b0;
    in_valid = 1'b0;
    enh_strobe = 1'b0;
    in_i = '0;
    in_q = '0;
    enh_factor = '0;
    cfg.modulation = MOD_QPSK;
    cfg.core_enable = '1;
    cfg.gate_enable = 1'b1;
    cfg.aw_tolerance = 6'd6;
    cfg.lock_count = 4'd3;
    cfg.unlock_count = 4'd4;
    cfg.id_persist = 4'd3;
    cfg.read_margin = 8'd4;
    cfg.lost_frames = 8'd4;
    cfg.rel_threshold = 2'd3;
    cfg.three_core = 1'b0;
    cfg.resync_request = 1'b0;
    cfg.apply_pending = 1'b0;
    cfg.apply_load = 1'b0;
    silent_phase = 1'b0;
    seen = '{default: 0};

    for (int phase = 0; phase < PHASES; phase++) begin
      bit qam;
      @(negedge clk);
      check_outputs();
      start_phase(phase);
      qam = phase % 3 == 1;
      cfg.modulation = qam ? MOD_16QAM : MOD_QPSK;
      repeat (RESET_CYCLES) begin
        @(negedge clk);
        drive_clock(1'b1, qam);
      end

      for (int step = 0; step < PHASE_CYCLES; step++) begin
        @(negedge clk);
        check_outputs();
        rst_n = 1'b1;
        if ($urandom_range(399) == 0) begin
          qam = !qam;
          cfg.modulation = qam ? MOD_16QAM : MOD_QPSK;
        end
        if ($urandom_range(299) == 0) begin
          int core;
          core = $urandom_range(CORES - 1);
          dead_until[core] = int'(cycle) + $urandom_range(100, 400);
        end
        if ($urandom_range(499) == 0) begin
          cfg.core_enable[$urandom_range(CORES-1)] ^= 1'b1;
        end
        drive_clock(1'b1, qam);
      end

      repeat (SETTLE_CYCLES) begin
        @(negedge clk);
        check_outputs();
        drive_clock(1'b0, qam);
      end
      check_settled(phase);
    end

    for (int phase = 0; phase < SILENT_PHASES; phase++) begin
      @(negedge clk);
      check_outputs();
      silent_words_phase(PHASES + phase, phase == 1);
    end

    for (int phase = 0; phase < SHORT_PHASES; phase++) begin
      @(negedge clk);
      check_outputs();
      short_group_phase(phase);
    end

    $display("combiner test: %0d words (%0d erased), %0d groups, %0d fault entries, %0d errors",
             words_checked, erased_checked, groups_checked, faults_entered, errors);
    if (errors != 0 || erased_checked == 0 || groups_checked == 0) begin
      $fatal(1, "combiner test failed");
    end
    $display("PASS");
    $finish;
  end

  // WATCHDOG
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: the test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
