module cfec_top_apb_traffic
  import cfec_pkg::*;
  import cfec_tb_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 presetn,
    input logic                 in_valid,
    input logic [SAMPLES_W-1:0] in_i,
    input logic [SAMPLES_W-1:0] in_q,
    input logic                 enh_strobe,
    input logic [FACTORS_W-1:0] enh_factor,
    input logic                 irq
);
  timeunit 1ns; timeprecision 1ps;

  // The reference below is a model in clocked processes, so it updates its
  // state with blocking assignments and reads the new values at once.
  /* verilator lint_off BLKSEQ */

  localparam longint HISTORY = 2048;  // clocks of reference values kept
  localparam longint SETTLE = 64;  // clocks a register may lag the sample ports
  localparam longint QUIET_CLOCKS = 80;  // after rst_n the testbench owns the bus
  localparam longint PRESETN_QUIET_CLOCKS = 400;  // and after presetn, up to its apply's load
  localparam longint TB_FRAME_QUIET = 40;  // clocks after a frame with a testbench request
  localparam int MIN_ROUNDS = 3;
  localparam int EWMA_RESET = 65536;
  localparam int BER_EDGE_RESET = 8;
  localparam int EWMA_SHIFT_RESET = 3;

  // REGISTER MAP
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_BUILD = 12'h004;
  localparam logic [11:0] ADDR_CTRL = 12'h008;
  localparam logic [11:0] ADDR_STATUS = 12'h00C;
  localparam logic [11:0] ADDR_CFG = 12'h010;
  localparam logic [11:0] ADDR_ACTIVE = 12'h030;
  localparam logic [11:0] ADDR_IRQ_RAW = 12'h080;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h084;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h088;
  localparam logic [11:0] ADDR_CORR_ONES = 12'h100;
  localparam logic [11:0] ADDR_CORR_ZEROS = 12'h120;
  localparam logic [11:0] ADDR_BLOCKS_DECODED = 12'h140;
  localparam logic [11:0] ADDR_BLOCKS_UNCORRECTABLE = 12'h148;
  localparam logic [11:0] ADDR_FRAMES_OUT = 12'h170;
  localparam logic [11:0] ADDR_BER_MARGIN = 12'h180;
  localparam logic [11:0] ADDR_BER_SAMPLES = 12'h1C0;
  localparam logic [11:0] ADDR_NOISE_VAR = 12'h200;
  localparam logic [31:0] CTRL_APPLY = 32'h1;
  localparam logic [31:0] CTRL_SNAPSHOT = 32'h4;
  localparam logic [31:0] CTRL_SNAPSHOT_CLEAR = 32'h8;
  localparam logic [7:0] IRQ_APPLY_DONE = 8'h80;
  localparam int CONFIGS = 5;
  localparam int COUNTERS = 2 + 2 * CORES + 1;  // decoded, uncorrectable, ones, zeros, frames

  // Writable fields of CFG_MODE to CFG_FAULT, and the case keys of their values
  localparam logic [31:0] WRITABLE[CONFIGS] = '{
      32'h0000_01F1,
      32'h000F_FF3F,
      32'h0000_FFFF,
      32'h0000_FF73,
      32'hFFFF_FFFF
  };

  function automatic string config_key(int k);
    case (k)
      0: return "cfg_mode";
      1: return "cfg_align";
      2: return "cfg_deskew";
      3: return "cfg_quant";
      default: return "cfg_fault";
    endcase
  endfunction

  // OPTIONS
  // +apb_from and +apb_to bound the clocks of the traffic. +apb_apply_frame
  // applies new values of every CFG register before that read-side frame,
  // given in hex by +apb_mode, +apb_align, +apb_deskew, +apb_quant and
  // +apb_fault, and +apb_clear clears APPLY_DONE ahead of that apply.
  // +both_resets=C lowers rst_n and presetn together from clock C.
  longint        from_clock;
  longint        both_resets_clock;
  longint        to_clock;
  int            apply_frame;
  bit            clear_requested;
  logic   [31:0] apply_values     [CONFIGS];
  logic   [31:0] case_values      [CONFIGS];

  longint        clock;
  int            failures;
  int            rounds;
  int            skipped_counter_checks;
  int            compared[string];  // checks made, by kind
  bit            applied;
  bit            apply_seen_done;
  bit            interrupted;  // presetn fell during the traffic's own transfer
  longint        reset_clock;  // last clock with a reset low
  longint        quiet_until;  // the testbench owns the bus up to this clock
  bit            shadows_written;
  bit            counters_checked;  // off once a reset has parted the design from the model
  longint        frames_base;  // frames the sink took before the last presetn
  longint        frames_snapshot;  // frames the sink took before the last snapshot clock
  longint        frames_snapshot_low;
  longint        frames_earlier[2];
  longint        tb_frame_clock;  // last clock in a frame of the testbench's own requests
  bit            running;  // both resets have risen once

  function automatic void fail(string text);
    failures++;
    cfec_top_tb.errors++;
    $display("%t ERROR apb traffic: %s", $time, text);
  endfunction

  // REFERENCE OF THE TRACKER REGISTERS
  // BER_MARGIN, BER_SAMPLES and NOISE_VAR are recomputed from the sample ports
  // with the rules of the channel-quality tracker, and every clock's values are
  // kept so that a read can be matched against the recent past.
  longint ber_margin       [TRIBS];
  longint ber_samples;
  int     ewma             [TRIBS];
  longint error_sum        [TRIBS];
  int     factor           [TRIBS];
  bit     in_group;
  int     group_clocks;
  longint margin_history   [HISTORY]                [TRIBS];
  longint samples_history  [HISTORY];
  int     noise_history    [HISTORY]                [TRIBS];
  bit     ber_checked;  // off once presetn has cleared the counters under other case values
  bit     noise_checked;  // off when a modulation change or presetn moves the rules
  int     ber_edge;
  int     ewma_shift;
  bit     modulation_16qam;

  function automatic int sample(input logic [SAMPLES_W-1:0] samples, int core, int lane);
    return int'($signed(samples[(core*LANES+lane)*SAMPLE_W+:SAMPLE_W]));
  endfunction

  function automatic int decision_level(int value);
    if (!modulation_16qam) return value >= 0 ? 64 : -64;
    if (value < -64) return -96;
    if (value < 0) return -32;
    if (value < 64) return 32;
    return 96;
  endfunction

  function automatic void close_group();
    for (int t = 0; t < TRIBS; t++) begin
      longint mean;
      longint weighted;
      longint step;
      int reciprocal;
      mean = error_sum[t] >>> 6;
      reciprocal = (16384 + factor[t] / 2) / factor[t];
      weighted = (mean * reciprocal) >>> 8;
      if (weighted > 'hFFFF) weighted = 'hFFFF;
      step = (weighted <<< 8) - longint'(ewma[t]);
      ewma[t] = int'(longint'(ewma[t]) + (step >>> (reset_set() ? EWMA_SHIFT_RESET : ewma_shift)));
      for (int k = 0; k < SWITCH_CANDIDATES; k++) begin
        step = (weighted <<< 8) - longint'(shift_ewma[k][t]);
        shift_ewma[k][t] = int'(longint'(shift_ewma[k][t]) + (step >>> candidate_shift(k)));
      end
      error_sum[t] = 0;
    end
    in_group = 1'b0;
  endfunction

  // BER_EDGE AND EWMA_SHIFT ACROSS AN APPLY
  // The reference keeps one BER_MARGIN count and one E for every clock at which
  // the new values may take over, from the model's load to 23 clocks after it,
  // and a read must match one of them.
  localparam int SWITCH_CANDIDATES = 24;
  int     edge_next;  // -1 while no apply changes BER_EDGE
  int     shift_next;  // -1 while no apply changes EWMA_SHIFT
  longint switch_clock;  // clock of the model's load, -1 until seen
  longint edge_margin[SWITCH_CANDIDATES][TRIBS];
  longint edge_history[HISTORY][SWITCH_CANDIDATES][TRIBS];
  int     shift_ewma[SWITCH_CANDIDATES][TRIBS];
  int     shift_history[HISTORY][SWITCH_CANDIDATES][TRIBS];

  function automatic bit switched(int k);
    return switch_clock >= 0 && clock >= switch_clock + longint'(k);
  endfunction

  // BER_EDGE AND EWMA_SHIFT ACROSS PRESETN
  // The reset values govern the words from the clock after the first low
  // clock. The counters restart from zero at a clock near the rise that the
  // pipeline decides, so a read after presetn must equal the reference at some
  // recent clock less the reference at some clock around the rise.
  localparam int BASE_SPAN = int'(SETTLE) + 8;
  localparam int RISE_BASE = int'(SETTLE) + 3;  // entry of the rise
  longint presetn_fall;  // first low clock of the last presetn, -1 none
  longint presetn_rise;  // first high clock after it, -1 while low or none
  bit     base_taken;
  longint base_margin[BASE_SPAN][SWITCH_CANDIDATES][TRIBS];
  longint base_samples[BASE_SPAN];

  function automatic bit reset_set();
    return presetn_fall >= 0 && clock > presetn_fall;
  endfunction

  function automatic int candidate_edge(int k);
    if (reset_set()) return BER_EDGE_RESET;
    return edge_next >= 0 && switched(k) ? edge_next : ber_edge;
  endfunction

  function automatic int candidate_shift(int k);
    if (reset_set()) return EWMA_SHIFT_RESET;
    return shift_next >= 0 && switched(k) ? shift_next : ewma_shift;
  endfunction

  function automatic longint base_clock(int b);
    return presetn_rise - SETTLE - 3 + longint'(b);
  endfunction

  // Counters since the rise against the history, candidates of one switch
  // time kept apart
  function automatic bit since_presetn(longint value, longint seen_clock, int which, int t);
    if (!base_taken) return 1'b0;
    for (longint k = seen_clock - SETTLE; k <= seen_clock + 4; k++) begin
      int slot;
      if (k < 0 || k >= clock || clock - k >= HISTORY) continue;
      slot = int'(k % HISTORY);
      for (int b = 0; b < BASE_SPAN; b++) begin
        if (base_clock(b) > k) continue;
        if (which == 1) begin
          if (samples_history[slot] - base_samples[b] == value) return 1'b1;
        end else if (edge_next < 0) begin
          if (margin_history[slot][t] - base_margin[b][0][t] == value) return 1'b1;
        end else begin
          for (int c = 0; c < SWITCH_CANDIDATES; c++) begin
            if (edge_history[slot][c][t] - base_margin[b][c][t] == value) return 1'b1;
          end
        end
      end
    end
    return 1'b0;
  endfunction

  // The testbench writes the case values again after its presetn, so the
  // tracker registers stay comparable only when those are the reset values of
  // BER_EDGE, EWMA_SHIFT and MOD.
  function automatic void take_case_values();
    for (int k = 0; k < CONFIGS; k++) case_values[k] = 32'(cfec_dpi_case(config_key(k)));
    if (case_values[3][15:8] != 8'(BER_EDGE_RESET) || case_values[3][6:4] != 3'(EWMA_SHIFT_RESET)) begin
      ber_checked   = 1'b0;
      noise_checked = 1'b0;
    end
    if (case_values[0][0] || modulation_16qam) noise_checked = 1'b0;
    counter_base = '{default: 0};
    margin_base  = '{default: 0};
    samples_base = 0;
  endfunction

  function automatic void take_base();
    for (int b = 0; b < BASE_SPAN; b++) begin
      int slot;
      slot = int'(base_clock(b) % HISTORY);
      base_samples[b] = samples_history[slot];
      for (int t = 0; t < TRIBS; t++) base_margin[b][0][t] = margin_history[slot][t];
      if (edge_next >= 0) base_margin[b] = edge_history[slot];
    end
    base_taken = 1'b1;
  endfunction

  function automatic void track(int t, int value);
    int error;
    int amplitude;
    error = value - decision_level(value);
    amplitude = value < 0 ? -value : value;
    error_sum[t] += longint'(error * error);
    if (amplitude < (reset_set() ? BER_EDGE_RESET : ber_edge)) ber_margin[t]++;
    for (int k = 0; k < SWITCH_CANDIDATES; k++) begin
      if (amplitude < candidate_edge(k)) edge_margin[k][t]++;
    end
  endfunction

  always @(posedge clk) begin
    int slot;
    if (!rst_n) begin
      in_group = 1'b0;
      group_clocks = 0;
      for (int t = 0; t < TRIBS; t++) begin
        ewma[t] = EWMA_RESET;
        error_sum[t] = 0;
        for (int k = 0; k < SWITCH_CANDIDATES; k++) shift_ewma[k][t] = EWMA_RESET;
      end
    end else if (in_valid) begin
      if (enh_strobe) begin
        if (in_group) close_group();
        in_group = 1'b1;
        group_clocks = 0;
        for (int t = 0; t < TRIBS; t++) begin
          factor[t] = int'(enh_factor[8*t+:8]);
          if (factor[t] < 16) factor[t] = 16;
        end
      end
      if (in_group) begin
        for (int c = 0; c < CORES; c++) begin
          for (int k = 0; k < 2; k++) begin
            int lane;
            lane = k * (LANES / 8);
            track(2 * c, sample(in_i, c, lane));
            track(2 * c, sample(in_q, c, lane));
            track(2 * c + 1, sample(in_i, c, LANES / 2 + lane));
            track(2 * c + 1, sample(in_q, c, LANES / 2 + lane));
          end
        end
        ber_samples += 4;
        group_clocks++;
        if (group_clocks == 16) close_group();
      end
    end
    slot = int'(clock % HISTORY);
    for (int t = 0; t < TRIBS; t++) begin
      margin_history[slot][t] = ber_margin[t];
      noise_history[slot][t]  = ewma[t] >>> 8;
    end
    samples_history[slot] = ber_samples;
    edge_history[slot] = edge_margin;
    for (int k = 0; k < SWITCH_CANDIDATES; k++) begin
      for (int t = 0; t < TRIBS; t++) shift_history[slot][k][t] = shift_ewma[k][t] >>> 8;
    end
    if (applied && switch_clock < 0 && cfec_dpi_next_frame() > apply_frame) switch_clock = clock;
    if (!rst_n || !presetn) quiet_until = clock + (presetn ? QUIET_CLOCKS : PRESETN_QUIET_CLOCKS);

    // Only the resets after the first start part the registers from the model
    if (running && (!rst_n || !presetn)) model_compared = 1'b0;
    if (running && !presetn) begin
      counters_checked = 1'b0;
      have_counts = 1'b0;
    end
    if (running && !presetn) begin
      if (presetn_rise >= 0 || presetn_fall < 0) begin
        presetn_fall = clock;
        presetn_rise = -1;
        base_taken = 1'b0;
        take_case_values();
      end
      frames_base = cfec_top_tb.frames_with_tlast;
    end
    if (presetn_fall >= 0 && presetn_rise < 0 && presetn) presetn_rise = clock;
    if (presetn_rise >= 0 && !base_taken && clock == presetn_rise + 4) take_base();

    // Only a lone rst_n leaves the decoder counters comparable
    if (running && !rst_n && presetn) begin
      split_due  = 1'b1;
      split_from = clock + 1;
    end
    if (rst_n && presetn) running = 1'b1;

    // Frames the sink took before the clock of a snapshot and two clocks
    // earlier, because the specification gives no clock for the increment
    if (presetn && cfec_top_tb.psel && cfec_top_tb.penable && cfec_top_tb.pready && cfec_top_tb.pwrite &&
        cfec_top_tb.paddr == ADDR_CTRL && (cfec_top_tb.pwdata & (CTRL_SNAPSHOT | CTRL_SNAPSHOT_CLEAR)) != 0) begin
      frames_snapshot = cfec_top_tb.frames_with_tlast - frames_base;
      frames_snapshot_low = frames_earlier[1] - frames_base;
    end
    frames_earlier[1] = frames_earlier[0];
    frames_earlier[0] = cfec_top_tb.frames_with_tlast;
    clock++;
  end

  function automatic bit history_kept(longint seen_clock);
    return clock - (seen_clock - SETTLE) < HISTORY;
  endfunction

  function automatic bit in_history(longint value, longint seen_clock, int which, int t);
    for (longint k = seen_clock - SETTLE; k <= seen_clock + 4; k++) begin
      int slot;
      if (k < 0 || k >= clock || clock - k >= HISTORY) continue;
      slot = int'(k % HISTORY);
      case (which)
        0: begin
          if (edge_next < 0 && margin_history[slot][t] == value) return 1'b1;
          if (edge_next >= 0) begin
            for (int c = 0; c < SWITCH_CANDIDATES; c++) if (edge_history[slot][c][t] == value) return 1'b1;
          end
        end
        1: if (samples_history[slot] == value) return 1'b1;
        default: begin
          if (shift_next < 0 && longint'(noise_history[slot][t]) == value) return 1'b1;
          if (shift_next >= 0) begin
            for (int c = 0; c < SWITCH_CANDIDATES; c++) begin
              if (longint'(shift_history[slot][c][t]) == value) return 1'b1;
            end
          end
        end
      endcase
    end
    return 1'b0;
  endfunction

  // INTERRUPT PIN
  // With IRQ_EN known to be zero the pin must stay low.
  logic [7:0] irq_enable;
  longint     enable_clock;  // clock of the last IRQ_EN write

  always @(posedge clk) begin
    if (!presetn) begin
      irq_enable   = '0;
      enable_clock = clock;
    end else if (irq_enable == 0 && clock > enable_clock + 3 && irq !== 1'b0) begin
      fail("irq high with IRQ_EN zero");
    end
  end

  // APB DRIVER
  // The bus belongs to the testbench during its own transfers, in the clocks
  // after each reset and in the frames of its applies and resynchronization.
  // MODEL STATUS
  // STATUS and IRQ_RAW are compared with the model only once its view has
  // been steady for longer than the front end takes to show a change.
  localparam longint STEADY_CLOCKS = 40;
  int     model_status;
  int     model_mask;
  int     model_irq;
  longint status_change_clock;
  longint irq_change_clock;
  bit     model_compared;  // off once a reset has parted the registers from the model
  logic   [7:0] cleared_sources;

  // The model decodes a whole frame at its read time, so it drains a block up
  // to a frame ahead of the design, and UNCORRECTABLE is compared only once
  // the model has had it for longer than that.
  localparam longint DRAIN_LEAD = 400;
  longint uncorrectable_clock;

  longint uncorrectable_deadline;  // the model must raise UNCORRECTABLE by then

  function automatic logic [7:0] compared_sources(longint seen_clock);
    logic [7:0] sources;
    sources = 8'hFB & ~cleared_sources;
    if (!model_irq[0] || uncorrectable_clock >= seen_clock - DRAIN_LEAD) sources[0] = 1'b0;
    return sources;
  endfunction

  always @(posedge clk) begin
    if (uncorrectable_deadline >= 0 && model_irq[0]) uncorrectable_deadline = -1;
    if (uncorrectable_deadline >= 0 && clock > uncorrectable_deadline) begin
      fail("IRQ_RAW showed UNCORRECTABLE that the model never raised");
      uncorrectable_deadline = -1;
    end
  end

  always @(posedge clk) begin
    int status;
    int mask;
    int raw;
    status = cfec_dpi_status(mask);
    raw = cfec_dpi_irq();
    if (status != model_status || mask != model_mask) status_change_clock = clock;
    if (raw != model_irq) irq_change_clock = clock;
    if (raw[0] && !model_irq[0]) uncorrectable_clock = clock;
    model_status = status;
    model_mask = mask;
    model_irq = raw;
  end

  function automatic bit steady(longint change_clock, longint seen_clock);
    return model_compared && change_clock < seen_clock - STEADY_CLOCKS;
  endfunction

  task automatic check_status();
    logic [31:0] status;
    longint start;
    start = clock;
    read_register(ADDR_STATUS, status);
    if (interrupted || !steady(status_change_clock, start)) return;
    compared["STATUS"]++;
    if ((status & model_mask) != (model_status & model_mask)) begin
      fail($sformatf("STATUS reads %h, the model has %h under mask %h", status, model_status,
                     model_mask));
    end
  endtask

  always @(posedge clk) begin
    int next;
    next = cfec_dpi_next_frame();
    if (next >= 0 && (next == int'(cfec_dpi_case("apply_frame")) ||
                      next == int'(cfec_dpi_case("return_apply_frame")) ||
                      next == int'(cfec_dpi_case("resync_frame")))) begin
      tb_frame_clock = clock;
    end
  end

  function automatic bit testbench_frame();
    return clock < tb_frame_clock + TB_FRAME_QUIET;
  endfunction

  function automatic bit bus_free();
    return presetn && rst_n && clock > quiet_until && !cfec_top_tb.psel && clock >= from_clock;
  endfunction

  // CFG_MODE as the testbench's own applies leave it
  function automatic logic [31:0] config_value(int k);
    if (k != 0) return case_values[k];
    if (cfec_top_tb.apply_frames.size() == 1) return 32'(cfec_dpi_case("apply_mode"));
    return case_values[0];
  endfunction

  function automatic bit register_writable(logic [11:0] address);
    return (address >= ADDR_CTRL && address < ADDR_STATUS) ||
        (address >= ADDR_CFG && address < ADDR_CFG + 12'(4 * CONFIGS)) ||
        address == ADDR_IRQ_EN || address == ADDR_IRQ_STATUS;
  endfunction

  task automatic transfer(input logic write, input logic [11:0] address, input logic [31:0] value,
                          input logic [3:0] strobes, output logic [31:0] data, output logic error,
                          input bit at_once = 1'b0);
    bit cut;
    // A round that waits across presetn holds values from before it
    while (!at_once && (!bus_free() || testbench_frame())) begin
      @(posedge clk);
      if (!presetn) interrupted = 1'b1;
    end
    cfec_top_tb.u_apb.transfer(write, address, value, write ? strobes : 4'h0, 3'($urandom_range(7)),
                               1'b1, data, error, cut);
    if (cut) interrupted = 1'b1;
  endtask

  task automatic write_register(input logic [11:0] address, input logic [31:0] value,
                                input logic [3:0] strobes = 4'hF);
    logic [31:0] data;
    logic error;
    transfer(1'b1, address, value, strobes, data, error);
    if (error && register_writable(address)) fail($sformatf("write of %h raised pslverr", address));
    if (address == ADDR_IRQ_EN && !interrupted) begin
      irq_enable   = (irq_enable & ~{8{strobes[0]}}) | (value[7:0] & {8{strobes[0]}});
      enable_clock = clock;
    end
  endtask

  task automatic read_register(input logic [11:0] address, output logic [31:0] data);
    logic error;
    transfer(1'b0, address, 32'h0, 4'h0, data, error);
    if (error) fail($sformatf("read of %h raised pslverr", address));
  endtask

  task automatic expect_register(input logic [11:0] address, input logic [31:0] expected,
                                 input string name);
    logic [31:0] data;
    read_register(address, data);
    if (!interrupted && data != expected) begin
      fail($sformatf("%s at %h reads %h, expected %h", name, address, data, expected));
    end
  endtask

  task automatic read_counter(input logic [11:0] address, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    read_register(address, low);
    read_register(address + 12'h4, high);
    if (high[31:16] != 0) fail($sformatf("counter HI at %h reads %h", address + 12'h4, high));
    value = longint'({high[15:0], low});
  endtask

  // COUNTERS WHILE THEY CHANGE
  // One snapshot, then every counter it holds. A block's corrections enter the
  // counters in the clock that counts the block, so the decoder counters of a
  // snapshot must equal the model's sums over exactly the blocks that its
  // BLOCKS_DECODED counts since the last clear. The tracker counters must equal
  // the reference at some clock shortly before the snapshot.
  longint last_counts[COUNTERS];
  bit     have_counts;

  function automatic longint model_sum(longint first_block, longint blocks, int which);
    return cfec_dpi_counter(blocks, which) - cfec_dpi_counter(first_block, which);
  endfunction

  // Counts since the last clear against the model's blocks cleared_blocks + 1
  // to cleared_blocks + period_blocks
  function automatic void check_exact(string name, longint value, longint cleared_blocks,
                                      longint period_blocks, int which);
    longint blocks;
    longint expected;
    blocks   = cleared_blocks + period_blocks;
    expected = model_sum(cleared_blocks, blocks, which);
    if (value != expected) begin
      fail($sformatf({"%s is %0d with BLOCKS_DECODED %0d since the last clear, the model ",
                      "gives %0d (%0d and %0d one and two blocks back)"}, name, value,
                     period_blocks, expected,
                     period_blocks > 0 ? model_sum(cleared_blocks, blocks - 1, which) : 0,
                     period_blocks > 1 ? model_sum(cleared_blocks, blocks - 2, which) : 0));
    end
  endfunction

  // The first candidate, and from presetn on counted from its rise
  function automatic longint reference_margin(longint seen_clock, int t);
    int slot;
    longint value;
    slot  = int'(seen_clock % HISTORY);
    value = edge_next >= 0 ? edge_history[slot][0][t] : margin_history[slot][t];
    if (base_taken) value -= base_margin[RISE_BASE][0][t];
    return value;
  endfunction

  function automatic bit tracker_match(longint value, longint seen_clock, int which, int t);
    if (presetn_fall >= 0) return since_presetn(value, seen_clock, which, t);
    return in_history(value, seen_clock, which, t);
  endfunction

  // ACROSS A LONE RST_N
  // The first snapshot after the reset holds every block counted before it,
  // because no block after it has drained yet. Its BLOCKS_DECODED tells the
  // model which of its blocks the reset cut short, and the blocks after the
  // reset are compared from there on.
  bit     split_due;
  longint split_from;  // first clock after the reset

  function automatic void take_split(longint blocks);
    int result;
    split_due = 1'b0;
    result = cfec_dpi_counted_at_reset(blocks);
    compared["rst_n splits"]++;
    $display("%t apb traffic: BLOCKS_DECODED %0d after rst_n, the model had counted %0d", $time,
             blocks, cfec_dpi_reset_mark());
    if (result == -2) begin
      fail("the first snapshot after rst_n came after the model drained a later block");
      counters_checked = 1'b0;
    end else if (result != 0) begin
      fail($sformatf("BLOCKS_DECODED is %0d after rst_n, the model had counted %0d blocks", blocks,
                     cfec_dpi_reset_mark()));
      counters_checked = 1'b0;
    end
  endfunction

  // With +apb_snapshot_clear every other round clears the counters with its
  // snapshot, and the values before each clear are added back, so that the
  // sums must still follow the model and the reference.
  bit     clear_counters;
  longint counter_base[COUNTERS];
  longint margin_base [TRIBS];
  longint samples_base;
  int     clears;

  task automatic check_counters();
    longint snapshot_clock;
    longint value;
    longint blocks;
    longint cleared_blocks;  // blocks counted before the last clear
    longint counts[COUNTERS];
    bit clearing;

    clearing = clear_counters && counters_checked && ber_checked && (rounds / 7) % 2 == 1;
    write_register(ADDR_CTRL, clearing ? CTRL_SNAPSHOT_CLEAR : CTRL_SNAPSHOT);
    snapshot_clock = clock - 2;
    read_counter(ADDR_BLOCKS_DECODED, counts[0]);
    read_counter(ADDR_BLOCKS_UNCORRECTABLE, counts[1]);
    for (int l = 0; l < CORES; l++) begin
      read_counter(ADDR_CORR_ONES + 12'(8 * l), counts[2+l]);
      read_counter(ADDR_CORR_ZEROS + 12'(8 * l), counts[2+CORES+l]);
    end
    read_counter(ADDR_FRAMES_OUT, counts[COUNTERS-1]);
    if (interrupted) return;

    // Decoder counters against the model
    cleared_blocks = counter_base[0];
    blocks = cleared_blocks + counts[0];
    if (counters_checked && split_due && snapshot_clock >= split_from) take_split(blocks);
    if (!counters_checked) begin
    end else if (cfec_dpi_counter(blocks, 0) < 0 || blocks == 0) begin
      skipped_counter_checks++;
    end else begin
      compared["decoder counters"]++;
      check_exact("BLOCKS_UNCORRECTABLE", counts[1], cleared_blocks, counts[0], 8);
      for (int l = 0; l < CORES; l++) begin
        check_exact($sformatf("CORR_ONES[%0d]", l), counts[2+l], cleared_blocks, counts[0], l);
        check_exact($sformatf("CORR_ZEROS[%0d]", l), counts[2+CORES+l], cleared_blocks,
                    counts[0], 4 + l);
      end
    end

    // Totals across the clears
    for (int k = 0; k < COUNTERS; k++) counts[k] += counter_base[k];
    if (clearing) begin
      counter_base = counts;
      clears++;
    end
    if (counts[COUNTERS-1] > frames_snapshot || counts[COUNTERS-1] < frames_snapshot_low) begin
      fail($sformatf("FRAMES_OUT is %0d at a snapshot after the sink took %0d frames",
                     counts[COUNTERS-1], frames_snapshot));
    end
    if (have_counts) begin
      for (int k = 0; k < COUNTERS; k++) begin
        if (counts[k] < last_counts[k]) begin
          fail($sformatf("counter %0d went down from %0d to %0d", k, last_counts[k], counts[k]));
        end
      end
    end
    last_counts = counts;
    have_counts = 1'b1;

    // Tracker counters against the reference
    if (ber_checked && !history_kept(snapshot_clock)) begin
      fail("the counter reads outlasted the reference history");
    end
    for (int t = 0; t < TRIBS; t++) begin
      read_counter(ADDR_BER_MARGIN + 12'(8 * t), value);
      value += margin_base[t];
      if (clearing) margin_base[t] = value;
      if (!interrupted && ber_checked && history_kept(snapshot_clock) &&
          !tracker_match(value, snapshot_clock, 0, t)) begin
        fail($sformatf("BER_MARGIN[%0d] is %0d, the reference had %0d at the snapshot", t, value,
                       reference_margin(snapshot_clock, t)));
      end
    end
    read_counter(ADDR_BER_SAMPLES, value);
    value += samples_base;
    if (clearing) samples_base = value;
    if (!interrupted && ber_checked) compared[clearing ? "counters cleared" : "BER counters"]++;
    if (!interrupted && ber_checked && base_taken) compared["BER counters after presetn"]++;
    if (!interrupted && ber_checked && history_kept(snapshot_clock) &&
        !tracker_match(value, snapshot_clock, 1, 0)) begin
      fail($sformatf("BER_SAMPLES is %0d, the reference had %0d at the snapshot", value,
                     samples_history[int'(snapshot_clock%HISTORY)] -
                     (base_taken ? base_samples[RISE_BASE] : 0)));
    end
  endtask

  // COUNTER PROBE
  // +apb_probe replaces the rounds by snapshots of the decoder counters one
  // after another, and every counter that differs from the model's total at
  // BLOCKS_DECODED fails with the totals one and two blocks either side.
  bit probe;

  task automatic probe_counters();
    longint counts[COUNTERS];
    longint snapshot_clock;
    write_register(ADDR_CTRL, CTRL_SNAPSHOT);
    snapshot_clock = clock - 2;
    read_counter(ADDR_BLOCKS_DECODED, counts[0]);
    for (int l = 0; l < CORES; l++) begin
      read_counter(ADDR_CORR_ONES + 12'(8 * l), counts[2+l]);
      read_counter(ADDR_CORR_ZEROS + 12'(8 * l), counts[2+CORES+l]);
    end
    if (interrupted || cfec_dpi_counter(counts[0] + 2, 0) < 0 || counts[0] < 2) return;
    compared["probes"]++;
    for (int k = 0; k < 2 * CORES; k++) begin
      longint value;
      value = counts[2+k];
      if (value != cfec_dpi_counter(counts[0], k)) begin
        fail($sformatf({"probe: snapshot at clock %0d, BLOCKS_DECODED %0d, counter %0d is %0d, ",
                        "model %0d %0d %0d %0d %0d"}, snapshot_clock, counts[0], k, value,
                       cfec_dpi_counter(counts[0] - 2, k), cfec_dpi_counter(counts[0] - 1, k),
                       cfec_dpi_counter(counts[0], k), cfec_dpi_counter(counts[0] + 1, k),
                       cfec_dpi_counter(counts[0] + 2, k)));
        compared["probes outside"]++;
      end
    end
  endtask

  // BACK-TO-BACK TRANSFERS
  // A setup phase follows each access phase with no idle clock between, and
  // every read must return its own register.
  task automatic check_back_to_back();
    logic [11:0] address[8];
    logic [31:0] value[8];
    logic        write[8];
    logic [31:0] data[];
    logic        error[];
    bit          cut;
    logic [31:0] shadow;
    shadow = (config_value(2) & ~WRITABLE[2]) | (32'($urandom()) & WRITABLE[2]);
    address = '{ADDR_CFG + 12'h8, ADDR_CFG + 12'h8, ADDR_ID, 12'h024, ADDR_BUILD,
                ADDR_CFG + 12'h8, ADDR_CFG + 12'h8, ADDR_IRQ_EN};
    value = '{shadow, 32'h0, 32'h0, 32'h0, 32'h0, config_value(2), 32'h0, 32'h0};
    write = '{1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0};
    while (!bus_free() || testbench_frame()) @(posedge clk);
    cfec_top_tb.u_apb.back_to_back(write, address, value, 1'b1, data, error, cut);
    if (cut) begin
      interrupted = 1'b1;
      return;
    end
    compared["back-to-back transfers"]++;
    if (data[1] != shadow) fail($sformatf("back-to-back CFG_DESKEW reads %h after a write of %h", data[1], shadow));
    if (data[2] != 32'hCFEC_0100) fail($sformatf("back-to-back ID reads %h", data[2]));
    if (data[3] != 0 || !error[3]) begin
      fail($sformatf("back-to-back unmapped read returns %h with pslverr %0d", data[3], error[3]));
    end
    if (data[4] != {8'(DECODE_DEPTH), 8'(COMMIT_BUDGET), 8'(ENGINES), 8'(N)}) begin
      fail($sformatf("back-to-back BUILD reads %h", data[4]));
    end
    if (data[6] != config_value(2)) begin
      fail($sformatf("back-to-back CFG_DESKEW reads %h after a write of %h", data[6], config_value(2)));
    end
    if (data[7] != {24'h0, irq_enable}) fail($sformatf("back-to-back IRQ_EN reads %h", data[7]));
    for (int k = 0; k < 8; k++) begin
      if (k != 3 && error[k]) fail($sformatf("back-to-back transfer %0d to %h raised pslverr", k, address[k]));
    end
  endtask

  task automatic check_noise_var();
    if (noise_checked) compared["NOISE_VAR"]++;
    if (noise_checked && presetn_fall >= 0) compared["NOISE_VAR after presetn"]++;
    for (int t = 0; t < TRIBS; t++) begin
      logic [31:0] data;
      read_register(ADDR_NOISE_VAR + 12'(4 * t), data);
      if (!interrupted && noise_checked &&
          (data[31:16] != 0 || !in_history(longint'(data[15:0]), clock - 2, 2, t))) begin
        fail($sformatf("NOISE_VAR[%0d] reads %h, the reference had %h", t, data,
                       noise_history[int'((clock-2)%HISTORY)][t]));
      end
    end
  endtask

  // INTERRUPTS WHILE SOURCES FIRE
  // Sources are sticky, so a pending bit seen once stays pending, and a
  // status of zero means nothing enabled was pending before the read.
  task automatic check_interrupts();
    logic [31:0] raw;
    logic [31:0] status;
    logic [ 7:0] enable;
    longint      status_clock;
    bit          pin_before;

    status_clock = clock;
    read_register(ADDR_IRQ_RAW, raw);
    if (raw[31:8] != 0) fail($sformatf("IRQ_RAW reads %h", raw));
    if (!interrupted && steady(irq_change_clock, status_clock)) compared["IRQ_RAW"]++;
    if (!interrupted && model_compared && raw[0] && !model_irq[0] && uncorrectable_deadline < 0) begin
      uncorrectable_deadline = clock + DRAIN_LEAD;
    end
    if (!interrupted && steady(irq_change_clock, status_clock) &&
        ((raw[7:0] ^ 8'(model_irq)) & compared_sources(status_clock)) != 0) begin
      fail($sformatf("IRQ_RAW reads %h, the model has %h outside bit 2", raw, model_irq));
    end
    case ($urandom_range(3))
      0: enable = raw[7:0];
      1: enable = ~raw[7:0];
      2: enable = 8'h00;
      default: enable = 8'($urandom());
    endcase
    write_register(ADDR_IRQ_EN, {24'h0, enable}, 4'(1 | ($urandom_range(15) & 32'hE)));
    expect_register(ADDR_IRQ_EN, {24'h0, enable}, "IRQ_EN");
    repeat (4) @(posedge clk);
    pin_before = irq;
    read_register(ADDR_IRQ_STATUS, status);
    status_clock = clock;
    if (interrupted) return;
    if (status[31:8] != 0 || (status[7:0] & ~enable) != 0) begin
      fail($sformatf("IRQ_STATUS reads %h with IRQ_EN %h", status, enable));
    end
    if ((status[7:0] & raw[7:0] & enable) != (raw[7:0] & enable)) begin
      fail($sformatf("IRQ_STATUS reads %h after IRQ_RAW read %h with IRQ_EN %h", status, raw,
                     enable));
    end
    if (status == 0 && pin_before) fail("irq was high while IRQ_STATUS reads zero");
    compared[status == 0 ? "irq low" : "irq high"]++;
    repeat (3) @(posedge clk);
    if (status != 0 && irq !== 1'b1) begin
      fail($sformatf("irq low %0d clocks after IRQ_STATUS read %h", clock - status_clock, status));
    end
    read_register(ADDR_IRQ_RAW, raw);
    if (!interrupted && (raw[7:0] & status[7:0]) != status[7:0]) begin
      fail($sformatf("IRQ_RAW reads %h after IRQ_STATUS read %h", raw, status));
    end

    // Writes to IRQ_RAW are ignored
    write_register(ADDR_IRQ_RAW, 32'h0000_00FF);
    read_register(ADDR_IRQ_RAW, status);
    if (!interrupted && (status[7:0] & raw[7:0]) != raw[7:0]) begin
      fail($sformatf("IRQ_RAW went from %h to %h after a write to it", raw, status));
    end
  endtask

  // APPLY_DONE is cleared while no apply is pending, so it must read zero
  // until the apply of the traffic loads.
  task automatic clear_apply_done();
    logic [31:0] raw;
    logic [31:0] status;
    read_register(ADDR_STATUS, status);
    read_register(ADDR_IRQ_RAW, raw);
    if (interrupted || status[0] || !raw[7]) return;
    write_register(ADDR_IRQ_EN, {24'h0, IRQ_APPLY_DONE});
    repeat (4) @(posedge clk);
    if (irq !== 1'b1) fail("irq low with APPLY_DONE pending and enabled alone");
    write_register(ADDR_IRQ_STATUS, {24'h0, IRQ_APPLY_DONE});
    read_register(ADDR_IRQ_RAW, raw);
    if (!interrupted && raw[7]) fail($sformatf("IRQ_RAW reads %h after APPLY_DONE was cleared", raw));
    cleared_sources = IRQ_APPLY_DONE;
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq high after the only enabled source was cleared");
    $display("%t apb traffic: APPLY_DONE cleared", $time);
  endtask

  // SHADOW AND READ-ONLY REGISTERS
  // Shadow writes without an apply must read back and leave the active set and
  // the traffic alone. The case values go back afterwards.
  task automatic check_shadows();
    for (int k = 0; k < CONFIGS; k++) begin
      logic [11:0] address;
      logic [31:0] value;
      logic [31:0] expected;
      logic [31:0] lanes;
      logic [ 3:0] strobes;
      address = ADDR_CFG + 12'(4 * k);
      value = $urandom();
      strobes = 4'($urandom_range(15));
      lanes = {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
      expected = (config_value(k) & ~(lanes & WRITABLE[k])) | (value & lanes & WRITABLE[k]);
      expect_register(address, config_value(k), "CFG before a shadow write");
      write_register(address, value, strobes);
      expect_register(address, expected, "CFG after a shadow write");
      expect_register(ADDR_ACTIVE + 12'(4 * k), config_value(k), "ACTIVE after a shadow write");
    end
    expect_register(ADDR_CTRL, 32'h0, "CTRL");
    for (int k = 0; k < CONFIGS; k++) write_register(ADDR_CFG + 12'(4 * k), config_value(k));
    for (int k = 0; k < CONFIGS; k++) begin
      expect_register(ADDR_CFG + 12'(4 * k), config_value(k), "CFG restored");
    end
  endtask

  task automatic check_read_only();
    logic [11:0] addresses[$] = '{
        ADDR_ID,
        ADDR_BUILD,
        ADDR_STATUS,
        ADDR_ACTIVE,
        ADDR_ACTIVE + 12'h4,
        ADDR_ACTIVE + 12'h8,
        ADDR_ACTIVE + 12'hC,
        ADDR_ACTIVE + 12'h10,
        ADDR_BLOCKS_DECODED,
        ADDR_BER_SAMPLES + 12'h4,
        ADDR_NOISE_VAR + 12'h1C
    };
    foreach (addresses[k]) write_register(addresses[k], $urandom(), 4'($urandom_range(15)));
    expect_register(ADDR_ID, 32'hCFEC_0100, "ID after a write");
    expect_register(ADDR_BUILD, {8'(DECODE_DEPTH), 8'(COMMIT_BUDGET), 8'(ENGINES), 8'(N)},
                    "BUILD after a write");
    for (int k = 0; k < CONFIGS; k++) begin
      expect_register(ADDR_ACTIVE + 12'(4 * k), config_value(k), "ACTIVE after a write");
    end
  endtask

  task automatic check_unmapped();
    logic [11:0] addresses[$] = '{
        12'h024,
        12'h02C,
        12'h044,
        12'h07C,
        12'h08C,
        12'h0FC,
        12'h1C8,
        12'h1FC,
        12'h220,
        12'h800,
        12'hFFC
    };
    addresses.push_back(12'h400 + 12'($urandom_range(255) * 4));
    foreach (addresses[k]) begin
      logic [31:0] data;
      logic error;
      transfer(1'b0, addresses[k], 32'h0, 4'h0, data, error);
      if (!interrupted && (!error || data != 0)) begin
        fail($sformatf("unmapped %h reads %h with pslverr %0d", addresses[k], data, error));
      end
    end

    // Writes there change nothing
    foreach (addresses[k]) begin
      logic [31:0] data;
      logic error;
      transfer(1'b1, addresses[k], $urandom(), 4'hF, data, error);
    end
    expect_register(ADDR_ID, 32'hCFEC_0100, "ID after unmapped writes");
    for (int k = 0; k < CONFIGS; k++) begin
      expect_register(ADDR_CFG + 12'(4 * k), config_value(k), "CFG after unmapped writes");
    end
  endtask

  // APPLY OF EVERY CFG REGISTER
  // The shadow set is written early in the frame before the one named and the
  // apply goes out in its second half, as the testbench places its own, so
  // that the model loads at the same boundary. Other traffic waits from two
  // frames ahead.
  function automatic bit apply_near();
    int next;
    next = cfec_dpi_next_frame();
    return !applied && apply_frame >= 0 && next >= apply_frame - 2 && next <= apply_frame;
  endfunction

  task automatic apply_when_due();
    longint remaining;
    logic [31:0] status;
    if (!apply_near() || cfec_dpi_next_frame() != apply_frame) return;
    remaining = cfec_dpi_next_boundary() - cfec_dpi_valid_clock();
    if (!shadows_written) begin
      if (remaining < 40) begin
        fail("the apply of every CFG register could not be placed");
        applied = 1'b1;
        return;
      end
      for (int k = 0; k < CONFIGS; k++) write_register(ADDR_CFG + 12'(4 * k), apply_values[k]);
      for (int k = 0; k < CONFIGS; k++) begin
        expect_register(ADDR_ACTIVE + 12'(4 * k), case_values[k], "ACTIVE before the apply");
      end
      shadows_written = 1'b1;
      return;
    end
    if (remaining > longint'(cfec_top_tb.frame_clocks) / 2) return;
    write_register(ADDR_CTRL, CTRL_APPLY);
    cfec_dpi_apply(int'(apply_values[0]), int'(apply_values[1]), int'(apply_values[2]),
                   int'(apply_values[3]), int'(apply_values[4]));
    read_register(ADDR_STATUS, status);
    if (!status[0]) fail("STATUS.APPLY_PENDING is low right after CTRL.APPLY");
    $display("%t apb traffic: apply of every CFG register before frame %0d", $time, apply_frame);
    applied = 1'b1;
    case_values = apply_values;
  endtask

  // A frame after the load the active set and APPLY_DONE show it
  task automatic check_applied();
    logic [31:0] raw;
    if (!applied || apply_seen_done || cfec_dpi_next_frame() <= apply_frame + 1) return;
    for (int k = 0; k < CONFIGS; k++) begin
      expect_register(ADDR_ACTIVE + 12'(4 * k), apply_values[k], "ACTIVE after the apply");
      expect_register(ADDR_CFG + 12'(4 * k), apply_values[k], "CFG after the apply");
    end
    read_register(ADDR_IRQ_RAW, raw);
    if (!interrupted && !raw[7]) fail("APPLY_DONE not pending after the apply loaded");
    apply_seen_done = 1'b1;
    cleared_sources = '0;
  endtask

  // BOTH RESETS
  // rst_n and presetn are sampled low in the same 8 clocks and high again in
  // the same clock, with the testbench's marks for each and the ID read and
  // rewrite of the case settings that follow its own presetn. Counters and
  // interrupts are then not compared at the end, as after its own resets.
  task automatic both_resets();
    beat_t mark;
    logic [31:0] data;
    logic error;
    cfec_top_tb.datapath_hold <= 1'b1;
    @(posedge clk);
    cfec_top_tb.presetn <= 1'b0;
    @(posedge clk);
    mark = '{kind: BEAT_DATA, default: '0};
    mark.kind = BEAT_INTERFACE_RESET;
    cfec_top_tb.scoreboard.push(mark);
    repeat (6) @(posedge clk);
    cfec_top_tb.datapath_hold <= 1'b0;
    @(posedge clk);
    cfec_top_tb.presetn <= 1'b1;
    transfer(1'b0, ADDR_ID, 32'h0, 4'h0, data, error, 1'b1);
    if (data != 32'hCFEC_0100 || error) fail($sformatf("ID reads %h after both resets", data));
    cfec_top_tb.program_case();
    cfec_top_tb.timed_reset_done = 1'b1;
    $display("%t apb traffic: rst_n and presetn low together", $time);
  endtask

  // SEQUENCE
  initial begin
    interrupted = 1'b0;
    running = 1'b0;
    model_compared = 1'b1;
    cleared_sources = '0;
    status_change_clock = 0;
    irq_change_clock = 0;
    uncorrectable_clock = 0;
    uncorrectable_deadline = -1;
    failures = 0;
    rounds = 0;
    skipped_counter_checks = 0;
    applied = 1'b0;
    apply_seen_done = 1'b0;
    shadows_written = 1'b0;
    have_counts = 1'b0;
    counters_checked = 1'b1;
    split_due = 1'b0;
    presetn_fall = -1;
    presetn_rise = -1;
    base_taken = 1'b0;
    frames_base = 0;
    frames_snapshot = 0;
    frames_snapshot_low = 0;
    frames_earlier = '{default: 0};
    tb_frame_clock = -1000;
    clock = 0;
    quiet_until = 0;
    ber_samples = 0;
    in_group = 1'b0;
    group_clocks = 0;
    irq_enable = '0;
    enable_clock = 0;
    for (int t = 0; t < TRIBS; t++) begin
      ber_margin[t] = 0;
      ewma[t] = EWMA_RESET;
      error_sum[t] = 0;
      factor[t] = 64;
    end
    if (!$value$plusargs("apb_from=%d", from_clock)) from_clock = -1;
    if (!$value$plusargs("apb_to=%d", to_clock)) to_clock = -1;
    if (!$value$plusargs("apb_apply_frame=%d", apply_frame)) apply_frame = -1;
    if (!$value$plusargs("both_resets=%d", both_resets_clock)) both_resets_clock = -1;
    clear_requested = $test$plusargs("apb_clear");
    clear_counters = $test$plusargs("apb_snapshot_clear");
    probe = $test$plusargs("apb_probe");
    clears = 0;
    samples_base = 0;
    for (int k = 0; k < COUNTERS; k++) counter_base[k] = 0;
    for (int t = 0; t < TRIBS; t++) margin_base[t] = 0;

    // Case values come from the model once the testbench has opened it
    @(posedge clk);
    @(posedge clk);
    for (int k = 0; k < CONFIGS; k++) case_values[k] = 32'(cfec_dpi_case(config_key(k)));
    apply_values = case_values;
    begin
      logic [31:0] value;
      if ($value$plusargs("apb_mode=%h", value)) apply_values[0] = value & WRITABLE[0];
      if ($value$plusargs("apb_align=%h", value)) apply_values[1] = value & WRITABLE[1];
      if ($value$plusargs("apb_deskew=%h", value)) apply_values[2] = value & WRITABLE[2];
      if ($value$plusargs("apb_quant=%h", value)) apply_values[3] = value & WRITABLE[3];
      if ($value$plusargs("apb_fault=%h", value)) apply_values[4] = value & WRITABLE[4];
    end
    modulation_16qam = case_values[0][0];
    ber_edge = int'(case_values[3][15:8]);
    ewma_shift = int'(case_values[3][6:4]);
    ber_checked = 1'b1;
    edge_next = apply_values[3][15:8] != case_values[3][15:8] ? int'(apply_values[3][15:8]) : -1;
    shift_next = apply_values[3][6:4] != case_values[3][6:4] ? int'(apply_values[3][6:4]) : -1;
    switch_clock = -1;
    for (int k = 0; k < SWITCH_CANDIDATES; k++) begin
      edge_margin[k] = '{default: 0};
      shift_ewma[k]  = '{default: EWMA_RESET};
    end
    noise_checked = cfec_dpi_case("apply_frame") < 0 && apply_values[0][0] == case_values[0][0];

    if (from_clock < 0) begin
      $display("apb traffic: off");
    end else begin
      $display("apb traffic: clocks %0d to %0d, apply before frame %0d, clear %0d", from_clock,
               to_clock, apply_frame, clear_requested);
      while (clock < from_clock) @(posedge clk);
      if (clear_requested) clear_apply_done();
      while (clock < to_clock) begin
        interrupted = 1'b0;
        if (apply_near()) begin
          apply_when_due();
          @(posedge clk);
          continue;
        end
        check_applied();
        if (both_resets_clock >= 0 && clock >= both_resets_clock) begin
          while (cfec_top_tb.psel || testbench_frame()) @(posedge clk);
          both_resets();
          both_resets_clock = -1;
          continue;
        end
        if (clock >= to_clock - 200) begin
          @(posedge clk);
          continue;
        end
        // The active set is in flux between the apply and its load
        if (applied && !apply_seen_done && (rounds % 7 == 3 || rounds % 7 == 4 || rounds % 7 == 6)) begin
          rounds++;
          continue;
        end
        if (probe) begin
          probe_counters();
          rounds++;
          continue;
        end
        if (split_due) begin
          check_counters();
          rounds++;
          continue;
        end
        case (rounds % 7)
          0: check_counters();
          1: check_interrupts();
          2: begin
            check_noise_var();
            check_status();
          end
          3: check_shadows();
          4: check_read_only();
          5: check_unmapped();
          default: check_back_to_back();
        endcase
        if (interrupted) $display("%t apb traffic: a round was cut by presetn", $time);
        rounds++;
        repeat ($urandom_range(40)) @(posedge clk);
      end
      $display("apb traffic: %0d rounds, %0d counter checks waited for the model", rounds,
               skipped_counter_checks);
      foreach (compared[kind]) $display("apb traffic: %0d checks of %s", compared[kind], kind);
      if (rounds < MIN_ROUNDS) fail($sformatf("only %0d rounds of APB traffic ran", rounds));
      if (apply_frame >= 0 && !apply_seen_done) fail("the apply of every CFG register never loaded");
      if (both_resets_clock >= 0) fail("the resets together never went out");
      if (split_due && counters_checked) fail("no counter snapshot after rst_n");
      if (base_taken && ber_checked && !compared.exists("BER counters after presetn"))
        fail("no BER counter check after presetn");
      if (base_taken && noise_checked && !compared.exists("NOISE_VAR after presetn"))
        fail("no NOISE_VAR check after presetn");
    end
  end

endmodule

bind cfec_top_tb cfec_top_apb_traffic u_apb_traffic (.*);
