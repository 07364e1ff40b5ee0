// Noise variance, quantizer thresholds, core faults and BER counts of all tributaries.
module cfec_tracker
  import cfec_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  logic                                                 in_valid,
    input  logic                [CORES*LANES*SAMPLE_W-1:0]       in_i,
    input  logic                [CORES*LANES*SAMPLE_W-1:0]       in_q,
    input  logic                                                 enh_strobe,
    input  logic                [               TRIBS-1:0][ 7:0] enh_factor,
           cfec_cfg_if.unit                                      cfg,
           cfec_quant_if.source                                  quant_0,
           cfec_quant_if.source                                  quant_1,
           cfec_quant_if.source                                  quant_2,
           cfec_quant_if.source                                  quant_3,
    output logic                [               CORES-1:0]       core_fault,
    output logic                [               CORES-1:0]       fault_entered,
    output logic                [               TRIBS-1:0][15:0] noise_var,
    output logic                                                 ber_sample_event,
    output logic                [               TRIBS-1:0][ 7:0] ber_margin_count,
    output logic                [                     7:0]       ber_sample_count
);

  localparam int VALUES = 4;  // subset values per tributary and clock
  localparam int GROUP_CLOCKS = 16;
  localparam int GROUP_COUNT_W = $clog2(GROUP_CLOCKS + 1);
  localparam int TAG_W = 2;  // group number modulo 4
  localparam int FACTOR_W = 8;
  localparam int RECIPROCAL_W = 11;  // round(16384 / F) reaches 1024
  localparam int ERROR_MAX = 64;
  localparam int ERROR_W = $clog2(ERROR_MAX + 1);
  localparam int SQUARE_W = 13;
  localparam int QUAD_W = SQUARE_W + 2;
  localparam int SUM_W = 20;
  localparam int MEAN_W = SUM_W - 6;
  localparam int VAR_W = 16;
  localparam int EWMA_W = 24;  // E never leaves [0, 2^24), 8 fraction bits
  localparam int COUNT_W = 8;
  localparam int RUN_W = 8;
  localparam int RECIPROCAL_SPLIT = 6;
  localparam int FACTOR_SPLIT = 4;
  localparam int SET_CLOCKS = 8;  // valid clocks a group needs to pass on a new set
  localparam int SET_COUNT_W = $clog2(SET_CLOCKS + 1);
  localparam int AMPLITUDE_W = SAMPLE_W;
  localparam logic [FACTOR_W-1:0] FACTOR_FLOOR = FACTOR_W'(16);
  localparam logic [EWMA_W-1:0] EWMA_RESET = EWMA_W'(65536);
  localparam logic [TAG_W-1:0] TAG_BEFORE_FIRST = '1;  // group -1

  typedef logic [SAMPLE_W-1:0] sample_t;
  typedef logic [THRESHOLDS-1:0][THRESHOLD_W-1:0] threshold_set_t;

  typedef struct packed {
    logic [2:0] ewma_shift;
    logic [7:0] fault_enter;
    logic [7:0] fault_exit;
  } update_set_t;

  // TABLES
  function automatic logic [ERROR_MAX:0][SQUARE_W-1:0] square_table();
    logic [ERROR_MAX:0][SQUARE_W-1:0] table_value;
    for (int value = 0; value <= ERROR_MAX; value++) begin
      table_value[value] = SQUARE_W'(value * value);
    end
    return table_value;
  endfunction

  function automatic logic [255:0][RECIPROCAL_W-1:0] reciprocal_table();
    logic [255:0][RECIPROCAL_W-1:0] table_value;
    for (int factor = 0; factor < 256; factor++) begin
      int floored;
      floored = factor < 16 ? 16 : factor;
      table_value[factor] = RECIPROCAL_W'((32768 + floored) / (2 * floored));
    end
    return table_value;
  endfunction

  localparam logic [ERROR_MAX:0][SQUARE_W-1:0] SQUARES = square_table();
  localparam logic [255:0][RECIPROCAL_W-1:0] RECIPROCALS = reciprocal_table();

  // INPUT REGISTERS
  logic                                                in_valid_1;
  logic                                                strobe_1;
  logic                                                qam_1;
  logic        [      7:0]                             ber_edge_1;
  logic        [     15:0]                             fault_level_1;
  update_set_t                                         update_set_1;
  logic        [TRIBS-1:0][  VALUES-1:0][SAMPLE_W-1:0] values_1;
  logic        [TRIBS-1:0][FACTOR_W-1:0]               factor_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_1 <= 1'b0;
      strobe_1   <= 1'b0;
    end else begin
      in_valid_1 <= in_valid;
      strobe_1   <= in_valid && enh_strobe;
    end
  end

  always_ff @(posedge clk) begin
    qam_1 <= cfg.modulation == MOD_16QAM;
    ber_edge_1 <= cfg.ber_edge;
    fault_level_1 <= cfg.fault_level;
    update_set_1 <= '{
        ewma_shift: cfg.ewma_shift,
        fault_enter: cfg.fault_enter,
        fault_exit: cfg.fault_exit
    };
    for (int trib = 0; trib < TRIBS; trib++) begin
      int base;
      base = (trib / POLS) * LANES + (trib % POLS) * LANES_PER_POL;
      values_1[trib][0] <= in_i[base*SAMPLE_W+:SAMPLE_W];
      values_1[trib][1] <= in_q[base*SAMPLE_W+:SAMPLE_W];
      values_1[trib][2] <= in_i[(base+LANES/8)*SAMPLE_W+:SAMPLE_W];
      values_1[trib][3] <= in_q[(base+LANES/8)*SAMPLE_W+:SAMPLE_W];
      factor_1[trib] <= enh_factor[trib] < FACTOR_FLOOR ? FACTOR_FLOOR : enh_factor[trib];
    end
  end

  // GROUPS
  logic                     group_open;
  logic [GROUP_COUNT_W-1:0] group_clocks;
  logic [        TAG_W-1:0] next_tag;
  logic [        TAG_W-1:0] open_tag;
  logic                     in_group_2;
  logic                     first_2;
  logic                     closes_open_2;
  logic                     last_2;
  logic [        TAG_W-1:0] tag_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_open    <= 1'b0;
      group_clocks  <= '0;
      next_tag      <= '0;
      open_tag      <= '0;
      in_group_2    <= 1'b0;
      first_2       <= 1'b0;
      closes_open_2 <= 1'b0;
      last_2        <= 1'b0;
      tag_2         <= '0;
    end else begin
      in_group_2 <= strobe_1 || (in_valid_1 && group_open);
      first_2 <= strobe_1;
      closes_open_2 <= strobe_1 && group_open;
      last_2        <= !strobe_1 && in_valid_1 && group_open
          && group_clocks == GROUP_COUNT_W'(GROUP_CLOCKS - 1);
      tag_2 <= strobe_1 ? next_tag : open_tag;
      if (strobe_1) begin
        group_open   <= 1'b1;
        group_clocks <= GROUP_COUNT_W'(1);
        open_tag     <= next_tag;
        next_tag     <= next_tag + 1'b1;
      end else if (in_valid_1 && group_open) begin
        group_clocks <= group_clocks + 1'b1;
        if (group_clocks == GROUP_COUNT_W'(GROUP_CLOCKS - 1)) begin
          group_open <= 1'b0;
        end
      end
    end
  end

  // SQUARED ERRORS
  logic        [TRIBS-1:0][      VALUES-1:0][SQUARE_W-1:0] squares_2;
  logic        [TRIBS-1:0][      VALUES-1:0]               below_edge_2;
  logic        [TRIBS-1:0][RECIPROCAL_W-1:0]               reciprocal_2;
  logic        [     15:0]                                 fault_level_2;
  update_set_t                                             update_set_2;

  function automatic logic [ERROR_W-1:0] error_magnitude(input sample_t sample, input logic qam);
    logic signed [SAMPLE_W:0] value;
    logic signed [SAMPLE_W:0] level;
    logic signed [SAMPLE_W:0] error;
    value = {sample[SAMPLE_W-1], sample};
    if (!qam) begin
      level = value >= 0 ? 9'sd64 : -9'sd64;
    end else if (value < -9'sd64) begin
      level = -9'sd96;
    end else if (value < 0) begin
      level = -9'sd32;
    end else if (value < 9'sd64) begin
      level = 9'sd32;
    end else begin
      level = 9'sd96;
    end
    error = value - level;
    return ERROR_W'(error < 0 ? -error : error);
  endfunction

  always_ff @(posedge clk) begin
    for (int trib = 0; trib < TRIBS; trib++) begin
      for (int value = 0; value < VALUES; value++) begin
        sample_t sample;
        logic [AMPLITUDE_W-1:0] amplitude;
        sample = values_1[trib][value];
        amplitude = sample[SAMPLE_W-1] ? AMPLITUDE_W'(-sample) : AMPLITUDE_W'(sample);
        squares_2[trib][value] <= SQUARES[error_magnitude(sample, qam_1)];
        below_edge_2[trib][value] <= amplitude < ber_edge_1;
      end
      reciprocal_2[trib] <= RECIPROCALS[factor_1[trib]];
    end
    fault_level_2 <= fault_level_1;
    update_set_2  <= update_set_1;
  end

  // QUAD SUMS
  logic                                      in_group_3;
  logic                                      first_3;
  logic                                      closes_open_3;
  logic                                      last_3;
  logic        [TAG_W-1:0]                   tag_3;
  logic        [TRIBS-1:0][      QUAD_W-1:0] quad_3;
  logic        [TRIBS-1:0][             2:0] margin_3;
  logic        [TRIBS-1:0][RECIPROCAL_W-1:0] reciprocal_3;
  logic        [     15:0]                   fault_level_3;
  update_set_t                               update_set_3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_group_3    <= 1'b0;
      first_3       <= 1'b0;
      closes_open_3 <= 1'b0;
      last_3        <= 1'b0;
      tag_3         <= '0;
    end else begin
      in_group_3    <= in_group_2;
      first_3       <= first_2;
      closes_open_3 <= closes_open_2;
      last_3        <= last_2;
      tag_3         <= tag_2;
    end
  end

  always_ff @(posedge clk) begin
    for (int trib = 0; trib < TRIBS; trib++) begin
      quad_3[trib] <= QUAD_W'(squares_2[trib][0]) + QUAD_W'(squares_2[trib][1])
          + QUAD_W'(squares_2[trib][2]) + QUAD_W'(squares_2[trib][3]);
      margin_3[trib] <= 3'(below_edge_2[trib][0]) + 3'(below_edge_2[trib][1])
          + 3'(below_edge_2[trib][2]) + 3'(below_edge_2[trib][3]);
    end
    reciprocal_3  <= reciprocal_2;
    fault_level_3 <= fault_level_2;
    update_set_3  <= update_set_2;
  end

  // GROUP SUMS
  logic        [  TRIBS-1:0][       SUM_W-1:0] sum;
  logic        [  TRIBS-1:0][     COUNT_W-1:0] margin_sum;
  logic        [COUNT_W-1:0]                   value_count;
  logic        [  TRIBS-1:0][RECIPROCAL_W-1:0] open_reciprocal;
  logic                                        ber_event;
  logic        [  TRIBS-1:0][     COUNT_W-1:0] ber_margin;
  logic        [COUNT_W-1:0]                   ber_count;
  logic                                        close_now;
  logic                                        last_4;
  logic        [  TAG_W-1:0]                   last_tag_4;
  logic                                        sum_closed;
  logic        [  TAG_W-1:0]                   sum_tag;
  logic        [  TRIBS-1:0][       SUM_W-1:0] sum_through;
  logic        [  TRIBS-1:0][     COUNT_W-1:0] margin_through;
  logic        [       15:0]                   last_fault_level_4;
  update_set_t                                 last_update_set_4;
  logic        [       15:0]                   sum_fault_level;
  update_set_t                                 sum_update_set;

  assign close_now = in_group_3 && ((first_3 && closes_open_3) || last_3);

  always_comb begin
    for (int trib = 0; trib < TRIBS; trib++) begin
      sum_through[trib] = sum[trib] + SUM_W'(quad_3[trib]);
      margin_through[trib] = margin_sum[trib] + COUNT_W'(margin_3[trib]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ber_event  <= 1'b0;
      last_4     <= 1'b0;
      last_tag_4 <= '0;
    end else begin
      ber_event  <= close_now;
      last_4     <= in_group_3 && last_3;
      last_tag_4 <= tag_3;
    end
  end

  always_ff @(posedge clk) begin
    last_fault_level_4 <= fault_level_3;
    last_update_set_4  <= update_set_3;
  end

  // A group closed by a strobe has its whole sum in the accumulator in the
  // strobe's own stage-3 clock, and a group closed by its sixteenth clock one
  // clock later. Both are read before the next group overwrites them.
  assign sum_closed = (in_group_3 && first_3 && closes_open_3) || last_4;
  assign sum_tag    = last_4 ? last_tag_4 : tag_3 - 1'b1;

  // The settings of a close are those the closing word entered with, the
  // strobe of the next group or the sixteenth clock, as for its samples.
  assign sum_fault_level = last_4 ? last_fault_level_4 : fault_level_3;
  assign sum_update_set  = last_4 ? last_update_set_4 : update_set_3;

  // A strobe closes the open group with the sums before its own sample
  always_ff @(posedge clk) begin
    if (in_group_3) begin
      if (first_3) begin
        for (int trib = 0; trib < TRIBS; trib++) begin
          sum[trib] <= SUM_W'(quad_3[trib]);
          margin_sum[trib] <= COUNT_W'(margin_3[trib]);
        end
        value_count <= COUNT_W'(VALUES);
        open_reciprocal <= reciprocal_3;
      end else begin
        sum <= sum_through;
        margin_sum <= margin_through;
        value_count <= value_count + COUNT_W'(VALUES);
      end
    end
    if (close_now) begin
      if (first_3) begin
        ber_margin <= margin_sum;
        ber_count  <= value_count;
      end else begin
        ber_margin <= margin_through;
        ber_count  <= value_count + COUNT_W'(VALUES);
      end
    end
  end

  assign ber_sample_event = ber_event;
  assign ber_margin_count = ber_margin;
  assign ber_sample_count = ber_count;

  // MEAN TIMES RECIPROCAL
  logic                                                              close_4;
  logic        [TAG_W-1:0]                                           close_tag_4;
  logic        [TRIBS-1:0]                                           bad_4;
  update_set_t                                                       update_set_4;
  logic        [TRIBS-1:0][             MEAN_W+RECIPROCAL_SPLIT-1:0] product_low_4;
  logic        [TRIBS-1:0][MEAN_W+RECIPROCAL_W-RECIPROCAL_SPLIT-1:0] product_high_4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_4     <= 1'b0;
      close_tag_4 <= '0;
    end else begin
      close_4     <= sum_closed;
      close_tag_4 <= sum_tag;
    end
  end

  always_ff @(posedge clk) begin
    update_set_4 <= sum_update_set;
    for (int trib = 0; trib < TRIBS; trib++) begin
      logic [MEAN_W-1:0] mean;
      mean = sum[trib][SUM_W-1:SUM_W-MEAN_W];
      bad_4[trib] <= 16'(mean) > sum_fault_level;
      product_low_4[trib] <= (MEAN_W + RECIPROCAL_SPLIT)'(mean)
          * (MEAN_W + RECIPROCAL_SPLIT)'(open_reciprocal[trib][RECIPROCAL_SPLIT-1:0]);
      product_high_4[trib] <= (MEAN_W + RECIPROCAL_W - RECIPROCAL_SPLIT)'(mean)
          * (MEAN_W + RECIPROCAL_W - RECIPROCAL_SPLIT)'(
          open_reciprocal[trib][RECIPROCAL_W-1:RECIPROCAL_SPLIT]);
    end
  end

  // SCALED MEAN
  localparam int PRODUCT_W = MEAN_W + RECIPROCAL_W;

  logic                               close_5;
  logic        [TAG_W-1:0]            close_tag_5;
  logic        [CORES-1:0]            bad_core_5;
  logic        [TRIBS-1:0][VAR_W-1:0] scaled_5;
  update_set_t                        update_set_5;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_5     <= 1'b0;
      close_tag_5 <= '0;
    end else begin
      close_5     <= close_4;
      close_tag_5 <= close_tag_4;
    end
  end

  always_ff @(posedge clk) begin
    update_set_5 <= update_set_4;
    for (int core = 0; core < CORES; core++) begin
      bad_core_5[core] <= bad_4[POLS*core] || bad_4[POLS*core+1];
    end
    for (int trib = 0; trib < TRIBS; trib++) begin
      logic [PRODUCT_W-1:0] product;
      logic [PRODUCT_W-9:0] shifted;
      product = PRODUCT_W'(product_low_4[trib])
          + (PRODUCT_W'(product_high_4[trib]) << RECIPROCAL_SPLIT);
      shifted = (PRODUCT_W - 8)'(product >> 8);
      scaled_5[trib] <= shifted > (PRODUCT_W - 8)'({VAR_W{1'b1}}) ? '1 : VAR_W'(shifted);
    end
  end

  // EWMA AND FAULT STATE
  // The state after the two latest groups is kept, because the set of group g
  // reads the state after group g-2 while group g-1 may already have closed.

  logic [TRIBS-1:0][EWMA_W-1:0] ewma_latest;
  logic [TRIBS-1:0][EWMA_W-1:0] ewma_previous;
  logic [TAG_W-1:0]             latest_tag;
  logic [CORES-1:0]             fault_latest;
  logic [CORES-1:0][ RUN_W-1:0] bad_run;
  logic [CORES-1:0][ RUN_W-1:0] good_run;
  logic [TRIBS-1:0][EWMA_W-1:0] ewma_next;
  logic [CORES-1:0]             fault_next;
  logic [CORES-1:0][ RUN_W-1:0] bad_run_next;
  logic [CORES-1:0][ RUN_W-1:0] good_run_next;
  logic [CORES-1:0]             entered_next;

  // One-clock groups can close on consecutive clocks, so the update is a loop
  // of one clock and cannot be pipelined. It is rewritten to keep a single
  // carry chain in the loop. With E >= 0 and the low 8 bits of W << 8 zero,
  // E + ((W << 8) - E) >>> s equals E - ceil(E / 2^s) + (W << (8 - s)) for
  // shifts of 0 to 7, and the result stays in [0, 2^24).
  always_comb begin
    for (int trib = 0; trib < TRIBS; trib++) begin
      logic [EWMA_W-1:0] current;
      logic [EWMA_W-1:0] target;
      logic remainder;
      current = ewma_latest[trib];
      target = EWMA_W'({scaled_5[trib], 8'h00} >> update_set_5.ewma_shift);
      remainder = |(current & ~({EWMA_W{1'b1}} << update_set_5.ewma_shift));
      ewma_next[trib] = current - (current >> update_set_5.ewma_shift) - EWMA_W'(remainder) + target;
    end
    for (int core = 0; core < CORES; core++) begin
      logic [RUN_W-1:0] bad_count;
      logic [RUN_W-1:0] good_count;
      bad_count = bad_run[core] == '1 ? bad_run[core] : bad_run[core] + 1'b1;
      good_count = good_run[core] == '1 ? good_run[core] : good_run[core] + 1'b1;
      fault_next[core] = fault_latest[core];
      bad_run_next[core] = '0;
      good_run_next[core] = '0;
      entered_next[core] = 1'b0;
      if (!fault_latest[core]) begin
        if (bad_core_5[core]) begin
          if (bad_count >= update_set_5.fault_enter) begin
            fault_next[core]   = 1'b1;
            entered_next[core] = 1'b1;
          end else begin
            bad_run_next[core] = bad_count;
          end
        end
      end else if (!bad_core_5[core]) begin
        if (good_count >= update_set_5.fault_exit) begin
          fault_next[core] = 1'b0;
        end else begin
          good_run_next[core] = good_count;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ewma_latest   <= {TRIBS{EWMA_RESET}};
      ewma_previous <= {TRIBS{EWMA_RESET}};
      latest_tag    <= TAG_BEFORE_FIRST;
      fault_latest  <= '0;
      bad_run       <= '0;
      good_run      <= '0;
      fault_entered <= '0;
    end else begin
      fault_entered <= close_5 ? entered_next : '0;
      if (close_5) begin
        ewma_previous <= ewma_latest;
        ewma_latest   <= ewma_next;
        latest_tag    <= close_tag_5;
        fault_latest  <= fault_next;
        bad_run       <= bad_run_next;
        good_run      <= good_run_next;
      end
    end
  end

  assign core_fault = fault_latest;

  always_comb begin
    for (int trib = 0; trib < TRIBS; trib++) begin
      noise_var[trib] = ewma_latest[trib][EWMA_W-1:8];
    end
  end

  // NEXT SET
  // The set for the next group is formed every clock from the factor of the
  // latest strobe and the state after the group before it. That state lands
  // at most 6 clocks after the latest strobe, so after SET_CLOCKS valid
  // clocks both stages below hold it.
  localparam int EFFECTIVE_W = EWMA_W + FACTOR_W;

  logic [      TRIBS-1:0][                    FACTOR_W-1:0] latest_factor;
  logic [SET_COUNT_W-1:0]                                   valid_since_strobe;
  logic                                                     set_load;
  logic                                                     use_previous;
  logic [      TRIBS-1:0][         EWMA_W+FACTOR_SPLIT-1:0] effective_low;
  logic [      TRIBS-1:0][EWMA_W+FACTOR_W-FACTOR_SPLIT-1:0] effective_high;
  logic [      TRIBS-1:0][                       VAR_W-1:0] next_sigma;

  always_ff @(posedge clk) begin
    if (in_valid && enh_strobe) begin
      for (int trib = 0; trib < TRIBS; trib++) begin
        latest_factor[trib] <= enh_factor[trib] < FACTOR_FLOOR ? FACTOR_FLOOR : enh_factor[trib];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_since_strobe <= '0;
    end else if (in_valid && enh_strobe) begin
      valid_since_strobe <= SET_COUNT_W'(1);
    end else if (in_valid && valid_since_strobe != '0
        && valid_since_strobe != SET_COUNT_W'(SET_CLOCKS)) begin
      valid_since_strobe <= valid_since_strobe + 1'b1;
    end
  end

  // No count before the first strobe, so group 0 keeps the reset set
  assign set_load = in_valid && enh_strobe && valid_since_strobe == SET_COUNT_W'(SET_CLOCKS);

  // The latest group may have closed and landed too, and then the state
  // before it is the previous one
  assign use_previous = latest_tag == next_tag - 1'b1;

  // PENDING FAULTS
  // A set that a short group holds back must still erase the cores faulted in
  // the groups it skipped, so fault states are ORed until a set takes them.
  // The union up to the latest group and up to the one before are kept for
  // the same reason as the two EWMA states.
  logic [CORES-1:0] pending_latest;
  logic [CORES-1:0] pending_previous;
  logic [CORES-1:0] pending_taken;

  assign pending_taken = use_previous ? pending_previous : pending_latest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_latest   <= '0;
      pending_previous <= '0;
    end else if (set_load) begin
      pending_previous <= '0;
      if (use_previous) begin
        pending_latest <= fault_latest;
      end else if (close_5) begin
        pending_latest <= fault_next;
      end else begin
        pending_latest <= '0;
      end
    end else if (close_5) begin
      pending_previous <= pending_latest;
      pending_latest   <= pending_latest | fault_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int trib = 0; trib < TRIBS; trib++) begin
      logic [EWMA_W-1:0] ewma;
      logic [FACTOR_W-1:0] factor;
      logic [EFFECTIVE_W-1:0] effective;
      logic [EFFECTIVE_W-15:0] shifted;
      ewma   = use_previous ? ewma_previous[trib] : ewma_latest[trib];
      factor = latest_factor[trib];
      effective_low[trib] <= (EWMA_W + FACTOR_SPLIT)'(ewma)
          * (EWMA_W + FACTOR_SPLIT)'(factor[FACTOR_SPLIT-1:0]);
      effective_high[trib] <= (EWMA_W + FACTOR_W - FACTOR_SPLIT)'(ewma)
          * (EWMA_W + FACTOR_W - FACTOR_SPLIT)'(factor[FACTOR_W-1:FACTOR_SPLIT]);
      effective = EFFECTIVE_W'(effective_low[trib])
          + (EFFECTIVE_W'(effective_high[trib]) << FACTOR_SPLIT);
      shifted = (EFFECTIVE_W - 14)'(effective >> 14);
      next_sigma[trib] <= shifted > (EFFECTIVE_W - 14)'({VAR_W{1'b1}}) ? '1 : VAR_W'(shifted);
    end
  end

  // THRESHOLDS
  // Thresholds saturate at 255, above every amplitude, so each compare in the
  // combiner keeps the outcome of the full 16-bit value.
  function automatic logic [THRESHOLD_W-1:0] saturate(input logic [VAR_W+1:0] value);
    return value > (VAR_W + 2)'({THRESHOLD_W{1'b1}}) ? '1 : THRESHOLD_W'(value);
  endfunction

  // Reference thresholds u1 to u3
  function automatic threshold_set_t reference_thresholds(input logic [VAR_W-1:0] sigma,
                                                          input int shift);
    threshold_set_t set;
    set[0] = saturate((VAR_W + 2)'(sigma >> shift));
    set[1] = saturate((VAR_W + 2)'(sigma >> (shift - 1)));
    set[2] = saturate((VAR_W + 2)'(sigma >> (shift - 2)));
    return set;
  endfunction

  // The sign bit of 16QAM has half the slope beyond the inner level
  function automatic threshold_set_t sign_thresholds(input logic [VAR_W-1:0] sigma);
    threshold_set_t set;
    logic [VAR_W+1:0] reference[THRESHOLDS];
    reference[0] = (VAR_W + 2)'(sigma >> 4);
    reference[1] = (VAR_W + 2)'(sigma >> 3);
    reference[2] = (VAR_W + 2)'(sigma >> 2);
    for (int level = 0; level < THRESHOLDS; level++) begin
      set[level] = reference[level] <= (VAR_W + 2)'(64) ? saturate(reference[level]) :
          saturate((reference[level] >> 1) + (VAR_W + 2)'(32));
    end
    return set;
  endfunction

  localparam logic [VAR_W-1:0] SIGMA_RESET = VAR_W'(256);  // E = 256.0 and F = 1.0

  logic [TRIBS-1:0][THRESHOLDS-1:0][THRESHOLD_W-1:0] qpsk_threshold;
  logic [TRIBS-1:0][THRESHOLDS-1:0][THRESHOLD_W-1:0] qam_outer_threshold;
  logic [TRIBS-1:0][THRESHOLDS-1:0][THRESHOLD_W-1:0] qam_sign_threshold;
  logic [CORES-1:0]                                  erase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int trib = 0; trib < TRIBS; trib++) begin
        qpsk_threshold[trib]      <= reference_thresholds(SIGMA_RESET, 5);
        qam_outer_threshold[trib] <= reference_thresholds(SIGMA_RESET, 4);
        qam_sign_threshold[trib]  <= sign_thresholds(SIGMA_RESET);
      end
      erase <= '0;
    end else if (set_load) begin
      for (int trib = 0; trib < TRIBS; trib++) begin
        qpsk_threshold[trib]      <= reference_thresholds(next_sigma[trib], 5);
        qam_outer_threshold[trib] <= reference_thresholds(next_sigma[trib], 4);
        qam_sign_threshold[trib]  <= sign_thresholds(next_sigma[trib]);
      end
      erase <= pending_taken;
    end
  end

  // QUANTIZER PORTS
  assign quant_0.qpsk_threshold      = qpsk_threshold[1:0];
  assign quant_0.qam_outer_threshold = qam_outer_threshold[1:0];
  assign quant_0.qam_sign_threshold  = qam_sign_threshold[1:0];
  assign quant_0.erase               = erase[0];
  assign quant_1.qpsk_threshold      = qpsk_threshold[3:2];
  assign quant_1.qam_outer_threshold = qam_outer_threshold[3:2];
  assign quant_1.qam_sign_threshold  = qam_sign_threshold[3:2];
  assign quant_1.erase               = erase[1];
  assign quant_2.qpsk_threshold      = qpsk_threshold[5:4];
  assign quant_2.qam_outer_threshold = qam_outer_threshold[5:4];
  assign quant_2.qam_sign_threshold  = qam_sign_threshold[5:4];
  assign quant_2.erase               = erase[2];
  assign quant_3.qpsk_threshold      = qpsk_threshold[7:6];
  assign quant_3.qam_outer_threshold = qam_outer_threshold[7:6];
  assign quant_3.qam_sign_threshold  = qam_sign_threshold[7:6];
  assign quant_3.erase               = erase[3];

endmodule
