// APB4 register block with shadowed configuration, counters and interrupts.
module cfec_regs
  import cfec_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   presetn,
    input  logic                                   psel,
    input  logic                                   penable,
    input  logic                                   pwrite,
    input  logic                  [APB_ADDR_W-1:0] paddr,
    input  logic                  [APB_DATA_W-1:0] pwdata,
    input  logic                  [           3:0] pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  [           2:0] pprot,    // every access is allowed
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  [APB_DATA_W-1:0] prdata,
    output logic                                   pready,
    output logic                                   pslverr,
           cfec_cfg_if.control                     cfg,
           cfec_status_if.control                  status,
    output logic                                   irq
);

  // REGISTER MAP
  typedef logic [APB_ADDR_W-1:0] address_t;
  typedef logic [APB_DATA_W-1:0] word_t;

  localparam address_t ADDR_ID = 'h000;
  localparam address_t ADDR_BUILD = 'h004;
  localparam address_t ADDR_CTRL = 'h008;
  localparam address_t ADDR_STATUS = 'h00C;
  localparam address_t ADDR_CFG_MODE = 'h010;
  localparam address_t ADDR_CFG_FAULT = 'h020;
  localparam address_t ADDR_ACTIVE_MODE = 'h030;
  localparam address_t ADDR_ACTIVE_FAULT = 'h040;
  localparam address_t ADDR_IRQ_RAW = 'h080;
  localparam address_t ADDR_IRQ_EN = 'h084;
  localparam address_t ADDR_IRQ_STATUS = 'h088;
  localparam address_t ADDR_COUNTERS = 'h100;
  localparam address_t ADDR_NOISE_VAR = 'h200;

  localparam word_t ID_VALUE = 32'hCFEC_0100;  // version 1.0
  localparam word_t BUILD_VALUE = {8'(DECODE_DEPTH), 8'(COMMIT_BUDGET), 8'(ENGINES), 8'(N)};

  // CONFIGURATION FIELDS
  typedef struct packed {
    logic [22:0] reserved_high;
    logic        gate_enable;
    logic [3:0]  core_enable;
    logic [2:0]  reserved_low;
    logic        modulation;
  } mode_t;

  typedef struct packed {
    logic [11:0] reserved_high;
    logic [3:0]  id_persist;
    logic [3:0]  unlock_count;
    logic [3:0]  lock_count;
    logic [1:0]  reserved_low;
    logic [5:0]  aw_tolerance;
  } align_t;

  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  lost_frames;
    logic [7:0]  read_margin;
  } deskew_t;

  typedef struct packed {
    logic [15:0] reserved_high;
    logic [7:0]  ber_edge;
    logic        reserved_middle;
    logic [2:0]  ewma_shift;
    logic [1:0]  reserved_low;
    logic [1:0]  rel_threshold;
  } quant_t;

  typedef struct packed {
    logic [7:0]  fault_exit;
    logic [7:0]  fault_enter;
    logic [15:0] fault_level;
  } fault_t;

  // Word order follows the addresses, CFG_MODE lowest
  typedef struct packed {
    fault_t  fault;
    quant_t  quant;
    deskew_t deskew;
    align_t  align;
    mode_t   mode;
  } config_t;

  localparam int CONFIG_WORDS = $bits(config_t) / APB_DATA_W;

  localparam config_t CONFIG_RESET = '{
      fault: '{fault_exit: 8'd8, fault_enter: 8'd4, fault_level: 16'd2048},
      quant: '{
          reserved_high: '0,
          ber_edge: 8'd8,
          reserved_middle: 1'b0,
          ewma_shift: 3'd3,
          reserved_low: '0,
          rel_threshold: 2'd3
      },
      deskew: '{reserved: '0, lost_frames: 8'd4, read_margin: 8'd4},
      align: '{
          reserved_high: '0,
          id_persist: 4'd3,
          unlock_count: 4'd4,
          lock_count: 4'd3,
          reserved_low: '0,
          aw_tolerance: 6'd6
      },
      mode: '{
          reserved_high: '0,
          gate_enable: 1'b1,
          core_enable: 4'hF,
          reserved_low: '0,
          modulation: 1'b0
      }
  };

  localparam config_t CONFIG_WRITABLE = '{
      fault: '1,
      quant: '{
          reserved_high: '0,
          ber_edge: '1,
          reserved_middle: 1'b0,
          ewma_shift: '1,
          reserved_low: '0,
          rel_threshold: '1
      },
      deskew: '{reserved: '0, lost_frames: '1, read_margin: '1},
      align: '{
          reserved_high: '0,
          id_persist: '1,
          unlock_count: '1,
          lock_count: '1,
          reserved_low: '0,
          aw_tolerance: '1
      },
      mode: '{
          reserved_high: '0,
          gate_enable: 1'b1,
          core_enable: '1,
          reserved_low: '0,
          modulation: 1'b1
      }
  };

  // COUNTERS
  // Counter k sits at ADDR_COUNTERS + 8k, LO word then HI word
  localparam int COUNTER_SLOTS = 25;
  localparam int COUNTER_INDEX_W = 5;
  localparam int COUNTER_W = 48;
  localparam int DROPPED_W = 8;
  localparam int CORR_ONES = 0;
  localparam int CORR_ZEROS = 4;
  localparam int BLOCKS_DECODED = 8;
  localparam int BLOCKS_UNCORRECTABLE = 9;
  localparam int SKEW_OVERFLOWS = 10;
  localparam int RESYNCS = 11;
  localparam int OUT_TRUNCATIONS = 12;
  localparam int OUT_DROPPED_BEATS = 13;
  localparam int FRAMES_OUT = 14;
  localparam int UNUSED_SLOT = 15;
  localparam int BER_MARGIN = 16;
  localparam int BER_SAMPLES = 24;

  // INTERRUPT SOURCES
  localparam int IRQ_SOURCES = 8;
  localparam int IRQ_UNCORRECTABLE = 0;
  localparam int IRQ_SKEW_OVERFLOW = 1;
  localparam int IRQ_OUT_TRUNCATED = 2;
  localparam int IRQ_LOCK_LOST = 3;
  localparam int IRQ_CORE_FAULT = 4;
  localparam int IRQ_ID_ALARM = 5;
  localparam int IRQ_RESYNC = 6;
  localparam int IRQ_APPLY_DONE = 7;

  // APB TRANSFER
  // pready follows presetn directly, so no transfer completes in reset and one
  // can start in the first clock after it.
  logic  setup;
  logic  write_access;
  word_t byte_mask;

  assign pready = presetn;
  assign setup = psel && !penable;
  assign write_access = psel && penable && pwrite;

  for (genvar lane = 0; lane < 4; lane++) begin : g_byte_mask
    assign byte_mask[8*lane+:8] = {8{pstrb[lane]}};
  end

  logic        config_select;
  logic  [2:0] config_index;
  logic        write_ctrl;
  logic        write_irq_enable;
  logic        write_irq_status;
  word_t       write_bits;

  assign config_index = paddr[4:2] - 3'(ADDR_CFG_MODE >> 2);
  assign config_select = paddr >= ADDR_CFG_MODE && paddr <= ADDR_CFG_FAULT + 3;
  assign write_bits = pwdata & byte_mask;
  assign write_ctrl = write_access && paddr[APB_ADDR_W-1:2] == ADDR_CTRL[APB_ADDR_W-1:2];
  assign write_irq_enable = write_access && paddr[APB_ADDR_W-1:2] == ADDR_IRQ_EN[APB_ADDR_W-1:2];
  assign write_irq_status = write_access
      && paddr[APB_ADDR_W-1:2] == ADDR_IRQ_STATUS[APB_ADDR_W-1:2];

  // CONTROL PULSES
  logic apply_write;
  logic snapshot;
  logic snapshot_clear;

  assign apply_write = write_ctrl && write_bits[0];
  assign snapshot = write_ctrl && (write_bits[2] || write_bits[3]);
  assign snapshot_clear = write_ctrl && write_bits[3];

  always_ff @(posedge clk) begin
    if (!presetn) begin
      cfg.resync_request <= 1'b0;
    end else begin
      cfg.resync_request <= write_ctrl && write_bits[1];
    end
  end

  // SHADOW AND ACTIVE SETS
  // The load takes the shadow as it stood before this clock, so a shadow write
  // in the load clock waits for the next apply.
  config_t shadow;
  config_t active;
  logic    apply_pending;
  logic    apply_load;

  // An unsynchronized read side has no frame boundary to wait for, so the
  // load follows in the next clock, also while rst_n holds the datapath.
  assign apply_load = apply_pending && (status.frame_boundary || !status.deskew_synced);

  always_ff @(posedge clk) begin
    if (!presetn) begin
      shadow <= CONFIG_RESET;
    end else if (write_access && config_select) begin
      for (int word = 0; word < CONFIG_WORDS; word++) begin
        if (config_index == 3'(word)) begin
          shadow[APB_DATA_W*word+:APB_DATA_W] <= (shadow[APB_DATA_W*word+:APB_DATA_W]
              & ~(byte_mask & CONFIG_WRITABLE[APB_DATA_W*word+:APB_DATA_W]))
              | (write_bits & CONFIG_WRITABLE[APB_DATA_W*word+:APB_DATA_W]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      active        <= CONFIG_RESET;
      apply_pending <= 1'b0;
    end else if (apply_load) begin
      active        <= shadow;
      apply_pending <= 1'b0;
    end else if (apply_write) begin
      apply_pending <= 1'b1;
    end
  end

  assign cfg.modulation = modulation_e'(active.mode.modulation);
  assign cfg.core_enable = active.mode.core_enable;
  assign cfg.gate_enable = active.mode.gate_enable;
  assign cfg.aw_tolerance = active.align.aw_tolerance;
  assign cfg.lock_count = active.align.lock_count;
  assign cfg.unlock_count = active.align.unlock_count;
  assign cfg.id_persist = active.align.id_persist;
  assign cfg.read_margin = active.deskew.read_margin;
  assign cfg.lost_frames = active.deskew.lost_frames;
  assign cfg.rel_threshold = active.quant.rel_threshold;
  assign cfg.ewma_shift = active.quant.ewma_shift;
  assign cfg.ber_edge = active.quant.ber_edge;
  assign cfg.fault_level = active.fault.fault_level;
  assign cfg.fault_enter = active.fault.fault_enter;
  assign cfg.fault_exit = active.fault.fault_exit;
  assign cfg.apply_pending = apply_pending;
  assign cfg.apply_load = apply_load;
  assign status.apply_done = apply_load;

  // Three-core mode needs exactly three enable bits
  always_comb begin
    int enabled;
    enabled = 0;
    for (int core = 0; core < CORES; core++) begin
      enabled += int'(active.mode.core_enable[core]);
    end
    cfg.three_core = enabled == 3;
  end

  // INTERRUPTS
  logic [IRQ_SOURCES-1:0] irq_raw;
  logic [IRQ_SOURCES-1:0] irq_enable;
  logic [IRQ_SOURCES-1:0] irq_event;
  logic [IRQ_SOURCES-1:0] irq_clear;
  logic [IRQ_SOURCES-1:0] irq_status;
  logic [      CORES-1:0] id_alarm_before;

  // A lane reports its loss of lock 8 clocks after the samples that caused it
  // entered, so the loss is masked with the enables those samples entered
  // with. A core stopped for fewer clocks than that then raises nothing.
  localparam int LOSS_DEPTH = COMBINER_DEPTH + ALIGNER_DEPTH + 1;

  logic [LOSS_DEPTH-1:0][CORES-1:0] loss_enable;

  always_ff @(posedge clk) begin
    if (!presetn) begin
      loss_enable <= {LOSS_DEPTH{CONFIG_RESET.mode.core_enable}};
    end else begin
      loss_enable <= {loss_enable[LOSS_DEPTH-2:0], active.mode.core_enable};
    end
  end

  // The tracker also runs on stopped cores, so its faults are masked by the
  // active enables. In the load clock the enables before the load still apply.
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_UNCORRECTABLE] = status.block_uncorrectable;
    irq_event[IRQ_SKEW_OVERFLOW] = status.skew_overflow;
    irq_event[IRQ_OUT_TRUNCATED] = status.truncation;
    irq_event[IRQ_LOCK_LOST] = |(status.lock_lost & loss_enable[LOSS_DEPTH-1]);
    irq_event[IRQ_CORE_FAULT] = |(status.fault_entered & active.mode.core_enable);
    irq_event[IRQ_ID_ALARM] = |(status.id_alarm & ~id_alarm_before);
    irq_event[IRQ_RESYNC] = status.resync;
    irq_event[IRQ_APPLY_DONE] = apply_load;
  end

  assign irq_clear = write_irq_status ? write_bits[IRQ_SOURCES-1:0] : '0;

  // A source firing in the clock of its clear stays pending
  always_ff @(posedge clk) begin
    if (!presetn) begin
      irq_raw         <= '0;
      irq_enable      <= '0;
      id_alarm_before <= '0;
    end else begin
      irq_raw         <= (irq_raw & ~irq_clear) | irq_event;
      id_alarm_before <= status.id_alarm;
      if (write_irq_enable) begin
        irq_enable <= (irq_enable & ~byte_mask[IRQ_SOURCES-1:0]) | write_bits[IRQ_SOURCES-1:0];
      end
    end
  end

  assign irq_status = irq_raw & irq_enable;
  assign irq = |irq_status;

  // COUNTER BANK
  logic [COUNTER_SLOTS-1:0][COUNTER_W-1:0] counter_values;

  for (genvar core = 0; core < CORES; core++) begin : g_core_counters
    cfec_regs_counter #(
        .INCREMENT_W(BLOCK_COUNT_W)
    ) u_ones (
        .clk           (clk),
        .presetn       (presetn),
        .increment     (status.corrected_ones[core]),
        .snapshot      (snapshot),
        .clear         (snapshot_clear),
        .snapshot_value(counter_values[CORR_ONES+core])
    );

    cfec_regs_counter #(
        .INCREMENT_W(BLOCK_COUNT_W)
    ) u_zeros (
        .clk           (clk),
        .presetn       (presetn),
        .increment     (status.corrected_zeros[core]),
        .snapshot      (snapshot),
        .clear         (snapshot_clear),
        .snapshot_value(counter_values[CORR_ZEROS+core])
    );
  end

  localparam int PULSE_COUNTERS = 6;
  localparam int PULSE_SLOTS[PULSE_COUNTERS] = '{
      BLOCKS_DECODED,
      BLOCKS_UNCORRECTABLE,
      SKEW_OVERFLOWS,
      RESYNCS,
      OUT_TRUNCATIONS,
      FRAMES_OUT
  };

  logic [PULSE_COUNTERS-1:0] pulses;

  assign pulses = {
    status.frame_out,
    status.truncation,
    status.resync,
    status.skew_overflow,
    status.block_uncorrectable,
    status.block_decoded
  };

  for (genvar index = 0; index < PULSE_COUNTERS; index++) begin : g_pulse_counters
    cfec_regs_counter #(
        .INCREMENT_W(1)
    ) u_counter (
        .clk           (clk),
        .presetn       (presetn),
        .increment     (pulses[index]),
        .snapshot      (snapshot),
        .clear         (snapshot_clear),
        .snapshot_value(counter_values[PULSE_SLOTS[index]])
    );
  end

  cfec_regs_counter #(
      .INCREMENT_W(DROPPED_W)
  ) u_dropped_beats (
      .clk           (clk),
      .presetn       (presetn),
      .increment     (status.dropped_beats),
      .snapshot      (snapshot),
      .clear         (snapshot_clear),
      .snapshot_value(counter_values[OUT_DROPPED_BEATS])
  );

  assign counter_values[UNUSED_SLOT] = '0;

  for (genvar tributary = 0; tributary < TRIBS; tributary++) begin : g_ber_counters
    cfec_regs_counter #(
        .INCREMENT_W(8)
    ) u_margin (
        .clk           (clk),
        .presetn       (presetn),
        .increment     (status.ber_sample_event ? status.ber_margin_count[tributary] : 8'd0),
        .snapshot      (snapshot),
        .clear         (snapshot_clear),
        .snapshot_value(counter_values[BER_MARGIN+tributary])
    );
  end

  cfec_regs_counter #(
      .INCREMENT_W(8)
  ) u_ber_samples (
      .clk           (clk),
      .presetn       (presetn),
      .increment     (status.ber_sample_event ? status.ber_sample_count : 8'd0),
      .snapshot      (snapshot),
      .clear         (snapshot_clear),
      .snapshot_value(counter_values[BER_SAMPLES])
  );

  // READ DATA
  // Read data and the error response are taken in the setup phase and held
  // through the access phase.
  word_t                       read_value;
  logic                        read_error;
  logic  [COUNTER_INDEX_W-1:0] counter_index;
  logic  [      COUNTER_W-1:0] counter_value;
  word_t                       status_value;

  assign counter_index = paddr[COUNTER_INDEX_W+2:3];
  assign counter_value = counter_values[counter_index];

  always_comb begin
    status_value = '0;
    status_value[0] = apply_pending;
    status_value[1] = status.deskew_synced;
    status_value[7:4] = status.lane_locked;
    status_value[11:8] = status.core_fault & active.mode.core_enable;
    status_value[15:12] = status.id_alarm;
    status_value[23:16] = status.core_id;
  end

  always_comb begin
    read_value = '0;
    read_error = 1'b0;
    case (paddr[APB_ADDR_W-1:2])
      ADDR_ID[APB_ADDR_W-1:2]: read_value = ID_VALUE;
      ADDR_BUILD[APB_ADDR_W-1:2]: read_value = BUILD_VALUE;
      ADDR_CTRL[APB_ADDR_W-1:2]: read_value = '0;
      ADDR_STATUS[APB_ADDR_W-1:2]: read_value = status_value;
      ADDR_IRQ_RAW[APB_ADDR_W-1:2]: read_value = word_t'(irq_raw);
      ADDR_IRQ_EN[APB_ADDR_W-1:2]: read_value = word_t'(irq_enable);
      ADDR_IRQ_STATUS[APB_ADDR_W-1:2]: read_value = word_t'(irq_status);
      default: begin
        if (config_select) begin
          read_value = shadow[APB_DATA_W*config_index+:APB_DATA_W];
        end else if (paddr >= ADDR_ACTIVE_MODE && paddr <= ADDR_ACTIVE_FAULT + 3) begin
          read_value = active[APB_DATA_W*3'(paddr[4:2]-3'(ADDR_ACTIVE_MODE>>2))+:APB_DATA_W];
        end else if (paddr[APB_ADDR_W-1:8] == ADDR_COUNTERS[APB_ADDR_W-1:8]
                     && int'(counter_index) < COUNTER_SLOTS
                     && int'(counter_index) != UNUSED_SLOT) begin
          read_value = paddr[2] ? word_t'(counter_value[COUNTER_W-1:APB_DATA_W])
              : counter_value[APB_DATA_W-1:0];
        end else if (paddr[APB_ADDR_W-1:5] == ADDR_NOISE_VAR[APB_ADDR_W-1:5]) begin
          read_value = word_t'(status.noise_var[paddr[4:2]]);
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!presetn) begin
      prdata  <= '0;
      pslverr <= 1'b0;
    end else if (setup) begin
      prdata  <= read_value;
      pslverr <= read_error;
    end
  end

endmodule
