// Frame search, lock and realignment of one core's soft bits.
module cfec_aligner
  import cfec_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               core_enable,
          cfec_cfg_if.unit    cfg,
          cfec_soft_if.sink   soft_in,
          cfec_lane_if.source lane
);

  localparam int COMPONENTS = 4;  // XI, XQ, YI, YQ
  localparam int WORD_SYMBOLS = 16;  // alignment word and marker, DP symbols each
  localparam int WORD_BITS = COMPONENTS * WORD_SYMBOLS;
  localparam logic [WORD_BITS-1:0] ALIGNMENT_WORD = 64'hB5C6_3E0F_4A93_D271;
  localparam int QPSK_SYMBOLS = LANES_PER_POL;  // DP symbols per clock
  localparam int QAM_SYMBOLS = LANES_PER_POL / 2;
  localparam int OFFSET_W = $clog2(QPSK_SYMBOLS);
  localparam int WINDOW_CLOCKS = OH_CLOCKS + 1;  // holds the alignment word and the marker
  localparam int SEARCH_SYMBOLS = QPSK_SYMBOLS + WORD_SYMBOLS - 1;
  localparam int QPSK_WINDOW = WINDOW_CLOCKS * QPSK_SYMBOLS;
  localparam int QAM_WINDOW = WINDOW_CLOCKS * QAM_SYMBOLS;
  localparam int TOLERANCE_W = 6;  // width of the tolerance field
  localparam int POSITION_W = $clog2(OH_CLOCKS + DATA_CLOCKS_3);
  localparam int RUN_W = 4;
  localparam int FINE_W = OFFSET_W / 2;  // shift in tributary bit pairs
  localparam int FINE_SPAN = 1 << FINE_W;
  localparam int COARSE_W = OFFSET_W - FINE_W;
  localparam int COARSE_BITS = TRIB_BITS + 2 * (FINE_SPAN - 1);
  localparam int FILL_W = $clog2(WINDOW_CLOCKS);
  localparam int ID_W = 4;
  localparam int COUNT_FIELD_W = 16;
  localparam int COUNT_LSB = 8;
  localparam int CHECK_W = 16;
  localparam int CHECK_LSB = 48;
  localparam int ID_COLUMNS = 4;  // check columns that cover the ID field
  localparam int LINE_STAGES = ALIGNER_DEPTH;

  typedef logic [COMPONENTS-1:0] symbol_t;
  typedef logic [CORE_BITS-1:0] hard_word_t;

  typedef enum logic [1:0] {
    HUNT,
    CHECK,
    LOCK
  } align_state_e;

  // CLOCK GATE
  // A disabled core keeps running until the samples that entered before the
  // disable have left the lane, because they keep the settings they entered
  // with. It then gets one more edge with its local reset asserted, so the
  // lane leaves lock and goes quiet before the clock stops.
  localparam int DRAIN_CLOCKS = COMBINER_DEPTH + LINE_STAGES;

  logic core_enabled;
  logic [DRAIN_CLOCKS-1:0] enable_line;  // enable of the samples in flight
  logic core_running;
  logic enabled_before;
  logic local_reset;
  logic gated_clk;

  assign core_enabled = core_enable;
  assign core_running = core_enabled || |enable_line;
  assign local_reset  = !rst_n || !core_running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_line <= '0;
      enabled_before <= 1'b1;
    end else begin
      enable_line <= {enable_line[DRAIN_CLOCKS-2:0], core_enabled};
      enabled_before <= core_running;
    end
  end

  cfec_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (core_running || enabled_before || !rst_n),
      .test_enable(1'b0),
      .gated_clk  (gated_clk)
  );

  // SYMBOLS
  function automatic hard_word_t hard_bits(input soft_t [CORE_BITS-1:0] word);
    hard_word_t bits;
    for (int index = 0; index < CORE_BITS; index++) begin
      bits[index] = word[index][SOFT_W-1];
    end
    return bits;
  endfunction

  function automatic symbol_t qpsk_symbol(input hard_word_t word, input int symbol);
    return {word[TRIB_BITS+2*symbol+1], word[TRIB_BITS+2*symbol], word[2*symbol+1], word[2*symbol]};
  endfunction

  function automatic symbol_t qam_symbol(input hard_word_t word, input int symbol);
    return {word[TRIB_BITS+4*symbol+2], word[TRIB_BITS+4*symbol], word[4*symbol+2], word[4*symbol]};
  endfunction

  function automatic logic [QPSK_WINDOW-1:0][COMPONENTS-1:0] qpsk_window(
      input hard_word_t [WINDOW_CLOCKS-1:0] words);
    logic [QPSK_WINDOW-1:0][COMPONENTS-1:0] symbols;
    for (int index = 0; index < QPSK_WINDOW; index++) begin
      symbols[index] = qpsk_symbol(words[index/QPSK_SYMBOLS], index % QPSK_SYMBOLS);
    end
    return symbols;
  endfunction

  function automatic logic [QAM_WINDOW-1:0][COMPONENTS-1:0] qam_window(
      input hard_word_t [WINDOW_CLOCKS-1:0] words);
    logic [QAM_WINDOW-1:0][COMPONENTS-1:0] symbols;
    for (int index = 0; index < QAM_WINDOW; index++) begin
      symbols[index] = qam_symbol(words[index/QAM_SYMBOLS], index % QAM_SYMBOLS);
    end
    return symbols;
  endfunction

  // INPUT AND SEARCH WINDOW
  // Word 0 of the window is the candidate clock, the oldest one held. No
  // match is taken until every word in the window arrived after reset and
  // after the last change of modulation or core count, so the hunt after an
  // apply never starts in a word entered under the old settings.
  logic       [       FILL_W-1:0] fill_count;
  logic                           qam_entered;
  logic                           three_entered;
  logic                           entered_changed;
  logic                           valid_1;
  logic                           stop_1;
  logic                           full_1;
  logic                           changed_1;
  logic                           qam_1;
  logic                           three_1;
  soft_t      [    CORE_BITS-1:0] word_1;
  logic                           erased_1;
  hard_word_t [WINDOW_CLOCKS-1:0] search_window;

  assign entered_changed = (soft_in.modulation == MOD_16QAM) != qam_entered
      || soft_in.three_core != three_entered;

  always_ff @(posedge gated_clk) begin
    if (local_reset) begin
      qam_entered   <= 1'b0;
      three_entered <= 1'b0;
      changed_1     <= 1'b0;
    end else begin
      if (soft_in.valid) begin
        qam_entered   <= soft_in.modulation == MOD_16QAM;
        three_entered <= soft_in.three_core;
      end
      changed_1 <= soft_in.valid && entered_changed;
    end
  end

  always_ff @(posedge gated_clk) begin
    if (local_reset) begin
      valid_1    <= 1'b0;
      stop_1     <= 1'b0;
      full_1     <= 1'b0;
      fill_count <= '0;
    end else begin
      valid_1 <= soft_in.valid;
      stop_1  <= !enable_line[COMBINER_DEPTH-1];
      full_1  <= fill_count == FILL_W'(WINDOW_CLOCKS - 1);
      if (soft_in.valid && entered_changed) begin
        fill_count <= FILL_W'(1);
      end else if (soft_in.valid && fill_count != FILL_W'(WINDOW_CLOCKS - 1)) begin
        fill_count <= fill_count + 1'b1;
      end
    end
  end

  always_ff @(posedge gated_clk) begin
    qam_1 <= soft_in.modulation == MOD_16QAM;
    three_1 <= soft_in.three_core;
    word_1 <= soft_in.soft_bits;
    erased_1 <= soft_in.erased;
    if (soft_in.valid) begin
      search_window <= {hard_bits(soft_in.soft_bits), search_window[WINDOW_CLOCKS-1:1]};
    end
  end

  // OFFSET SEARCH
  logic [QPSK_WINDOW-1:0][COMPONENTS-1:0] search_qpsk;
  logic [QAM_WINDOW-1:0][COMPONENTS-1:0] search_qam;
  symbol_t [SEARCH_SYMBOLS-1:0] search_symbols;

  assign search_qpsk = qpsk_window(search_window);
  assign search_qam  = qam_window(search_window);

  always_comb begin
    for (int index = 0; index < SEARCH_SYMBOLS; index++) begin
      search_symbols[index] = qam_1 && index < QAM_WINDOW ? search_qam[index] : search_qpsk[index];
    end
  end

  logic                     valid_2;
  logic                     stop_2;
  logic                     full_2;
  logic                     qam_2;
  logic                     three_2;
  soft_t [   CORE_BITS-1:0] word_2;
  logic                     erased_2;
  logic  [QPSK_SYMBOLS-1:0] match_3;

  always_ff @(posedge gated_clk) begin
    if (local_reset) begin
      valid_2 <= 1'b0;
      stop_2  <= 1'b0;
      full_2  <= 1'b0;
    end else begin
      valid_2 <= valid_1;
      stop_2  <= stop_1;
      full_2  <= full_1 && !changed_1;
    end
  end

  always_ff @(posedge gated_clk) begin
    qam_2 <= qam_1;
    three_2 <= three_1;
    word_2 <= word_1;
    erased_2 <= erased_1;
  end

  for (genvar offset = 0; offset < QPSK_SYMBOLS; offset++) begin : g_offset
    cfec_aligner_offset #(
        .WORD_BITS     (WORD_BITS),
        .ALIGNMENT_WORD(ALIGNMENT_WORD),
        .QAM_OFFSET    (offset < QAM_SYMBOLS),
        .TOLERANCE_W   (TOLERANCE_W)
    ) u_offset (
        .clk      (gated_clk),
        .symbols  (search_symbols[offset+:WORD_SYMBOLS]),
        .full     (full_2),
        .qam      (qam_2),
        .tolerance(cfg.aw_tolerance),
        .match    (match_3[offset])
    );
  end

  // MATCHES
  logic                  valid_3;
  logic                  stop_3;
  logic                  qam_3;
  logic                  three_3;
  soft_t [CORE_BITS-1:0] word_3;
  logic                  erased_3;

  always_ff @(posedge gated_clk) begin
    if (local_reset) begin
      valid_3 <= 1'b0;
      stop_3  <= 1'b0;
    end else begin
      valid_3 <= valid_2;
      stop_3  <= stop_2;
    end
  end

  always_ff @(posedge gated_clk) begin
    qam_3 <= qam_2;
    three_3 <= three_2;
    word_3 <= word_2;
    erased_3 <= erased_2;
  end

  // FIRST MATCH
  // A node takes the offset from its lower half whenever that half matched.
  logic [OFFSET_W:0][QPSK_SYMBOLS-1:0]               node_found;
  logic [OFFSET_W:0][QPSK_SYMBOLS-1:0][OFFSET_W-1:0] node_offset;

  for (genvar offset = 0; offset < QPSK_SYMBOLS; offset++) begin : g_leaf
    assign node_found[0][offset]  = match_3[offset];
    assign node_offset[0][offset] = OFFSET_W'(offset);
  end

  for (genvar level = 0; level < OFFSET_W; level++) begin : g_level
    localparam int NODES = QPSK_SYMBOLS >> (level + 1);

    for (genvar node = 0; node < NODES; node++) begin : g_node
      assign node_found[level+1][node] = node_found[level][2*node] || node_found[level][2*node+1];
      assign node_offset[level+1][node] = node_found[level][2*node] ?
          node_offset[level][2*node] : node_offset[level][2*node+1];
    end

    for (genvar node = NODES; node < QPSK_SYMBOLS; node++) begin : g_unused
      assign node_found[level+1][node]  = 1'b0;
      assign node_offset[level+1][node] = '0;
    end
  end

  // FRAME STATE
  align_state_e                  state;
  logic         [  OFFSET_W-1:0] frame_offset;
  logic         [POSITION_W-1:0] position;
  logic         [     RUN_W-1:0] match_run;
  logic         [     RUN_W-1:0] miss_run;
  logic                          qam_before;
  logic                          three_before;
  logic                          any_match;
  logic         [  OFFSET_W-1:0] lowest_match;
  logic                          settings_changed;
  logic         [POSITION_W-1:0] data_clocks;
  logic         [POSITION_W-1:0] last_position;
  logic                          expected_match;
  logic                          at_expected;
  logic                          frame_found;
  logic         [  OFFSET_W-1:0] found_offset;
  logic                          lost;
  logic                          frame_missed;  // the frame being emitted missed its word
  logic                          emit;

  assign any_match = node_found[OFFSET_W][0];
  assign lowest_match = node_offset[OFFSET_W][0];

  assign settings_changed = qam_3 != qam_before || three_3 != three_before;
  assign data_clocks = three_3 ? POSITION_W'(DATA_CLOCKS_3) : POSITION_W'(DATA_CLOCKS_4);
  assign last_position = data_clocks + POSITION_W'(OH_CLOCKS - 1);
  assign expected_match = match_3[frame_offset];
  assign at_expected = state != HUNT && position == '0;
  assign frame_found = valid_3 && !settings_changed
      && ((state == HUNT && any_match) || at_expected);
  assign found_offset = state == HUNT ? lowest_match : frame_offset;
  assign emit = valid_3 && !settings_changed && state == LOCK && position != '0
      && position <= data_clocks;

  always_ff @(posedge gated_clk) begin
    if (local_reset) begin
      state        <= HUNT;
      frame_offset <= '0;
      position     <= '0;
      match_run    <= '0;
      miss_run     <= '0;
      qam_before   <= 1'b0;
      three_before <= 1'b0;
      lost         <= 1'b0;
      frame_missed <= 1'b0;
    end else begin
      lost <= 1'b0;
      if (frame_found) begin
        frame_missed <= state == LOCK && !expected_match;
      end

      // A stop too short for the local reset still ends the lock, because
      // the samples of its clocks are lost
      if (stop_3) begin
        state <= HUNT;
        lost  <= state == LOCK;
      end else if (valid_3) begin
        qam_before   <= qam_3;
        three_before <= three_3;
        position     <= position == last_position ? '0 : position + 1'b1;
        if (settings_changed) begin
          state <= HUNT;
          lost  <= state == LOCK;
        end else begin
          case (state)
            HUNT: begin
              if (any_match) begin
                frame_offset <= lowest_match;
                position     <= POSITION_W'(1);
                match_run    <= RUN_W'(1);
                miss_run     <= '0;
                if (cfg.lock_count <= RUN_W'(1)) begin
                  state <= LOCK;
                end else begin
                  state <= CHECK;
                end
              end
            end
            CHECK: begin
              if (at_expected) begin
                if (!expected_match) begin
                  state <= HUNT;
                end else if (match_run + 1'b1 >= cfg.lock_count) begin
                  state <= LOCK;
                end else begin
                  match_run <= match_run + 1'b1;
                end
              end
            end
            LOCK: begin
              if (at_expected) begin
                if (expected_match) begin
                  miss_run <= '0;
                end else if (miss_run + 1'b1 >= cfg.unlock_count) begin
                  state <= HUNT;
                  lost  <= 1'b1;
                end else begin
                  miss_run <= miss_run + 1'b1;
                end
              end
            end
            default: state <= HUNT;
          endcase
        end
      end
    end
  end

  // HISTORY AND MARKER
  soft_t      [     CORE_BITS-1:0]                 previous_word;
  logic                                            previous_erased;
  hard_word_t [ WINDOW_CLOCKS-2:0]                 history;
  hard_word_t [ WINDOW_CLOCKS-1:0]                 marker_words;
  logic       [   QPSK_WINDOW-1:0][COMPONENTS-1:0] marker_qpsk;
  logic       [    QAM_WINDOW-1:0][COMPONENTS-1:0] marker_qam;
  symbol_t    [SEARCH_SYMBOLS-1:0]                 marker_candidates;
  symbol_t    [  WORD_SYMBOLS-1:0]                 marker_next;
  logic       [     WORD_BITS-1:0]                 marker;
  logic                                            marker_matched;

  assign marker_words = {hard_bits(word_3), history};
  assign marker_qpsk  = qpsk_window(marker_words);
  assign marker_qam   = qam_window(marker_words);

  // The marker follows the alignment word at the found offset. In 16QAM a
  // position past the window repeats the last symbol of the window.
  always_comb begin
    for (int index = 0; index < SEARCH_SYMBOLS; index++) begin
      int qam_index;
      qam_index = WORD_SYMBOLS + index < QAM_WINDOW ? WORD_SYMBOLS + index : QAM_WINDOW - 1;
      marker_candidates[index] = qam_3 ? marker_qam[qam_index] : marker_qpsk[WORD_SYMBOLS+index];
    end
  end

  cfec_aligner_shift #(
      .ELEMENT_W(COMPONENTS),
      .INPUTS   (SEARCH_SYMBOLS),
      .OUTPUTS  (WORD_SYMBOLS),
      .STEP     (1),
      .SHIFT_W  (OFFSET_W)
  ) u_marker_shift (
      .in   (marker_candidates),
      .shift(found_offset),
      .out  (marker_next)
  );

  always_ff @(posedge gated_clk) begin
    if (valid_3) begin
      previous_word <= word_3;
      previous_erased <= erased_3;
      history <= ($bits(history))'({hard_bits(word_3), history} >> CORE_BITS);
    end
    if (frame_found) begin
      marker <= marker_next;
      marker_matched <= state == HUNT || expected_match;
    end
  end

  // MARKER CHECK
  // The ID is read from markers whose ID columns check, because at the 16QAM
  // threshold a whole marker is wrong in about a third of the frames.
  logic [      CHECK_W-1:0] check_columns;
  logic                     marker_right;
  logic                     id_readable;
  logic [         ID_W-1:0] marker_id;
  logic [COUNT_FIELD_W-1:0] marker_count;

  assign check_columns = marker[CHECK_LSB+:CHECK_W]
      ^ ~(marker[0+:CHECK_W] ^ marker[CHECK_W+:CHECK_W] ^ marker[2*CHECK_W+:CHECK_W]);

  always_ff @(posedge gated_clk) begin
    marker_right <= check_columns == '0;
    id_readable <= marker_matched && check_columns[ID_COLUMNS-1:0] == '0;
    marker_id <= marker[ID_W-1:0];
    marker_count <= marker[COUNT_LSB+:COUNT_FIELD_W];
  end

  // COARSE SHIFT
  // A data clock is the tail of the previous word from the frame offset on,
  // followed by the head of this word.
  logic                                  emit_b;
  logic                                  frame_start_b;
  logic                                  locked_b;
  logic                                  lost_b;
  logic                                  erased_b;
  logic                                  missed_b;
  logic  [  FINE_W-1:0]                  fine_b;
  soft_t [    POLS-1:0][COARSE_BITS-1:0] coarse_b;
  soft_t [    POLS-1:0][COARSE_BITS-1:0] coarse_next;
  logic  [OFFSET_W-1:0]                  shift_pairs;

  assign shift_pairs = qam_3 ? OFFSET_W'({frame_offset, 1'b0}) : frame_offset;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_coarse
    cfec_aligner_shift #(
        .ELEMENT_W(SOFT_W),
        .INPUTS   (2 * TRIB_BITS),
        .OUTPUTS  (COARSE_BITS),
        .STEP     (2 * FINE_SPAN),
        .SHIFT_W  (COARSE_W)
    ) u_shift (
        .in   ({word_3[pol*TRIB_BITS+:TRIB_BITS], previous_word[pol*TRIB_BITS+:TRIB_BITS]}),
        .shift(shift_pairs[OFFSET_W-1:FINE_W]),
        .out  (coarse_next[pol])
    );
  end

  always_ff @(posedge gated_clk) begin
    if (local_reset) begin
      emit_b        <= 1'b0;
      frame_start_b <= 1'b0;
      locked_b      <= 1'b0;
      lost_b        <= 1'b0;
    end else begin
      emit_b        <= emit;
      frame_start_b <= emit && position == POSITION_W'(1);
      locked_b      <= state == LOCK;
      lost_b        <= lost;
    end
  end

  always_ff @(posedge gated_clk) begin
    erased_b <= previous_erased || (frame_offset != '0 && erased_3);
    missed_b <= frame_missed;
    fine_b   <= shift_pairs[FINE_W-1:0];
    coarse_b <= coarse_next;
  end

  // FINE SHIFT AND LANE OUTPUT
  logic [ ID_W-1:0] candidate_id;
  logic [RUN_W-1:0] id_run;
  logic             id_usable;
  logic [RUN_W-1:0] id_run_next;

  assign id_usable = id_readable && marker_id < ID_W'(CORES);
  assign id_run_next = id_run != '0 && marker_id == candidate_id ?
      (id_run == '1 ? id_run : id_run + 1'b1) : RUN_W'(1);

  always_ff @(posedge gated_clk) begin
    if (local_reset) begin
      lane.valid         <= 1'b0;
      lane.frame_start   <= 1'b0;
      lane.locked        <= 1'b0;
      lane.lock_lost     <= 1'b0;
      lane.core_id       <= '0;
      lane.core_id_valid <= 1'b0;
      lane.frame_count   <= '0;
      lane.count_valid   <= 1'b0;
      candidate_id       <= '0;
      id_run             <= '0;
    end else begin
      lane.valid       <= emit_b;
      lane.frame_start <= frame_start_b;
      lane.locked      <= locked_b;
      lane.lock_lost   <= lost_b;
      if (lost_b) begin
        lane.core_id_valid <= 1'b0;
        lane.count_valid   <= 1'b0;
        id_run             <= '0;
      end else if (frame_start_b) begin
        lane.frame_count <= marker_right ? marker_count : lane.frame_count + 1'b1;
        lane.count_valid <= lane.count_valid || marker_right;
        if (id_usable) begin
          candidate_id <= marker_id;
          id_run       <= id_run_next;
          if (id_run_next >= cfg.id_persist) begin
            lane.core_id       <= 2'(marker_id);
            lane.core_id_valid <= 1'b1;
          end
        end
      end
    end
  end

  // LINE VALID
  // Follows the three search stages, the coarse shift and the lane output on
  // the free-running clock, so it keeps running while the core is stopped.
  logic [LINE_STAGES-1:0] line_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= '0;
    end else begin
      line_valid <= {line_valid[LINE_STAGES-2:0], soft_in.line_valid};
    end
  end

  assign lane.line_valid = line_valid[LINE_STAGES-1];

  soft_t [POLS-1:0][TRIB_BITS-1:0] fine_next;

  for (genvar pol = 0; pol < POLS; pol++) begin : g_fine
    cfec_aligner_shift #(
        .ELEMENT_W(SOFT_W),
        .INPUTS   (COARSE_BITS),
        .OUTPUTS  (TRIB_BITS),
        .STEP     (2),
        .SHIFT_W  (FINE_W)
    ) u_shift (
        .in   (coarse_b[pol]),
        .shift(fine_b),
        .out  (fine_next[pol])
    );
  end

  always_ff @(posedge gated_clk) begin
    lane.erased    <= erased_b;
    lane.missed    <= missed_b;
    lane.soft_bits <= fine_next;
  end

endmodule
