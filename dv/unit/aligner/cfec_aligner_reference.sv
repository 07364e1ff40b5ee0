// Word-level reference of one frame aligner, written from the interface specification.
package cfec_aligner_reference_pkg;
  import cfec_pkg::*;

  localparam logic [63:0] ALIGNMENT_WORD = 64'hB5C6_3E0F_4A93_D271;
  localparam int WORD_SYMBOLS = 16;
  localparam int COMPONENTS = 4;

  typedef soft_t [CORE_BITS-1:0] word_t;

  typedef struct {
    word_t bits;
    bit erased;
    bit missed;  // the frame's alignment word missed in lock
    bit frame_start;
    int frame_count;
    bit count_valid;
    int core_id;
    bit core_id_valid;
  } lane_record_t;

  typedef enum {
    HUNT,
    CHECK,
    LOCK
  } state_e;

  // Position of bit k (0 sign, 1 b1) of component c of DP symbol j in a clock word
  function automatic int word_index(bit qam, int symbol, int component, int bit_index);
    int pol;
    int dimension;
    pol = component / 2;
    dimension = component % 2;
    if (!qam) return pol * TRIB_BITS + 2 * symbol + dimension;
    return pol * TRIB_BITS + 4 * symbol + 2 * dimension + bit_index;
  endfunction

  function automatic int symbols_per_clock(bit qam);
    return qam ? LANES_PER_POL / 2 : LANES_PER_POL;
  endfunction

  function automatic int data_clocks(bit three_core);
    return three_core ? DATA_CLOCKS_3 : DATA_CLOCKS_4;
  endfunction

  class aligner_reference;
    bit qam;
    bit three_core;
    int tolerance;
    int lock_count;
    int unlock_count;
    int id_persist;
    int window_clocks;

    word_t words[$];
    bit erased[$];
    lane_record_t expected[$];
    int locks_lost;
    int frames_emitted;

    state_e state;
    int offset;
    int position;
    int match_run;
    int miss_run;
    int frame_clock;
    bit frame_matched;  // the alignment word of the current frame matched
    int frame_count;
    bit count_valid;
    int candidate_id;
    int id_run;
    int accepted_id;
    bit accepted_valid;
    int next_candidate;
    int lock_clock;  // candidate clock of the first lock since restart, or -1
    int unlock_words;  // words received at the last unlock, or -1
    int hunt_from;  // first word under the current settings

    function new();
      window_clocks = OH_CLOCKS + 1;
      restart();
    endfunction

    function void restart();
      words.delete();
      erased.delete();
      expected.delete();
      state = HUNT;
      offset = 0;
      position = 0;
      match_run = 0;
      miss_run = 0;
      frame_count = 0;
      count_valid = 0;
      candidate_id = 0;
      id_run = 0;
      accepted_id = 0;
      accepted_valid = 0;
      next_candidate = 0;
      lock_clock = -1;
      frame_matched = 0;
      unlock_words = -1;
      hunt_from = 0;
      locks_lost = 0;
      frames_emitted = 0;
    endfunction

    // Datapath reset in mid-traffic keeps the counts of the run
    function void reset();
      int lost;
      int emitted;
      lost = locks_lost;
      emitted = frames_emitted;
      restart();
      locks_lost = lost;
      frames_emitted = emitted;
    endfunction

    function void enter_lock(int clock);
      state = LOCK;
      if (lock_clock < 0) lock_clock = clock;
    endfunction

    function bit sign(int symbol, int component);
      int clock;
      clock = symbol / symbols_per_clock(qam);
      return words[clock][word_index(qam, symbol%symbols_per_clock(qam), component, 0)][2];
    endfunction

    // Sign bits of 16 DP symbols from a stream position, bit 4i+j on symbol i
    function logic [63:0] sign_word(int first_symbol);
      logic [63:0] value;
      for (int symbol = 0; symbol < WORD_SYMBOLS; symbol++) begin
        for (int component = 0; component < COMPONENTS; component++) begin
          value[COMPONENTS*symbol+component] = sign(first_symbol + symbol, component);
        end
      end
      return value;
    endfunction

    function bit word_found(int clock, int symbol_offset);
      return $countones(
          sign_word(clock * symbols_per_clock(qam) + symbol_offset) ^ ALIGNMENT_WORD) <= tolerance;
    endfunction

    function void emit(int data_clock);
      lane_record_t record;
      int first_symbol;
      int span;
      span = symbols_per_clock(qam);
      first_symbol = (frame_clock + OH_CLOCKS + data_clock) * span + offset;
      record.bits = '0;
      for (int symbol = 0; symbol < span; symbol++) begin
        int source;
        source = first_symbol + symbol;
        for (int component = 0; component < COMPONENTS; component++) begin
          for (int bit_index = 0; bit_index < (qam ? 2 : 1); bit_index++) begin
            record.bits[word_index(qam, symbol, component, bit_index)] =
                words[source/span][word_index(qam, source%span, component, bit_index)];
          end
        end
      end
      record.erased = erased[frame_clock+OH_CLOCKS+data_clock]
          || (offset != 0 && erased[frame_clock+OH_CLOCKS+data_clock+1]);
      record.missed = !frame_matched;
      record.frame_start = data_clock == 0;
      if (data_clock == 0) begin
        logic [63:0] marker;
        logic [15:0] columns;
        bit right;
        int id;
        marker = sign_word(frame_clock * span + offset + WORD_SYMBOLS);
        columns = marker[63:48] ^ ~(marker[15:0] ^ marker[31:16] ^ marker[47:32]);
        right = columns == 0;
        id = marker[3:0];
        frame_count = right ? marker[23:8] : (frame_count + 1) % 65536;
        count_valid = count_valid || right;
        // Other markers are skipped and leave the run as it is
        if (frame_matched && columns[3:0] == 0 && id < CORES) begin
          id_run = id_run != 0 && id == candidate_id ? (id_run < 15 ? id_run + 1 : 15) : 1;
          candidate_id = id;
          if (id_run >= id_persist) begin
            accepted_id = id;
            accepted_valid = 1;
          end
        end
        frames_emitted++;
      end
      record.frame_count = frame_count;
      record.count_valid = count_valid;
      record.core_id = accepted_id;
      record.core_id_valid = accepted_valid;
      expected.push_back(record);
    endfunction

    function void unlock();
      state = HUNT;
      locks_lost++;
      unlock_words = words.size();
      accepted_valid = 0;
      count_valid = 0;
      id_run = 0;
    endfunction

    // Called before the first word under a new modulation or core count. Every
    // candidate clock decided from then on reads the new settings.
    function void change_settings(bit new_qam, bit new_three_core);
      qam = new_qam;
      three_core = new_three_core;
      hunt_from = words.size();
    endfunction

    // Candidate clock c is decided once clock c + window_clocks - 1 has arrived
    function void add_word(word_t word, bit word_erased);
      words.push_back(word);
      erased.push_back(word_erased);
      while (next_candidate + window_clocks <= words.size()) begin
        decide(next_candidate);
        next_candidate++;
      end
    endfunction

    function void decide(int clock);
      int frame_clocks;
      int lowest;
      // The first word under new settings ends a lock and writes no data
      // clock, and the hunt takes no alignment word that starts before it
      if (clock < hunt_from) begin
        if (state == LOCK) unlock();
        state = HUNT;
        return;
      end

      frame_clocks = OH_CLOCKS + data_clocks(three_core);
      lowest = -1;
      for (int candidate = symbols_per_clock(qam) - 1; candidate >= 0; candidate--) begin
        if (word_found(clock, candidate)) lowest = candidate;
      end

      if (state == HUNT) begin
        if (lowest >= 0) begin
          offset = lowest;
          match_run = 1;
          miss_run = 0;
          frame_clock = clock;
          frame_matched = 1;
          position = 1;
          if (lock_count <= 1) enter_lock(clock);
          else state = CHECK;
        end else begin
          position = position == frame_clocks - 1 ? 0 : position + 1;
        end
        return;
      end

      if (position == 0) begin
        bit hit;
        hit = word_found(clock, offset);
        if (state == CHECK) begin
          if (!hit) state = HUNT;
          else if (match_run + 1 >= lock_count) enter_lock(clock);
          else match_run++;
        end else if (hit) begin
          miss_run = 0;
        end else if (miss_run + 1 >= unlock_count) begin
          unlock();
        end else begin
          miss_run++;
        end
        frame_clock   = clock;
        frame_matched = hit;
      end else if (state == LOCK && position <= data_clocks(three_core)) begin
        emit(position - 1);
      end
      position = position == frame_clocks - 1 ? 0 : position + 1;
    endfunction

  endclass

endpackage
