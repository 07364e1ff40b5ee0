// Group-level reference of the tracker and the combiners, written from the interface specification.
package cfec_front_reference_pkg;
  import cfec_pkg::*;

  localparam int GROUP_CLOCKS = 16;
  localparam int SET_CLOCKS = 8;  // a shorter group passes on no set
  localparam int VALUES = 4;

  typedef struct {
    int unsigned margin[TRIBS];
    int unsigned count;
    bit [CORES-1:0] entered;
    longint ewma[TRIBS];
  } group_record_t;

  typedef struct {
    soft_t [CORE_BITS-1:0] bits;
    bit erased;
    bit silent;
    bit set_erase;  // the quantizer set erases the core
    longint cycle;
  } word_record_t;

  typedef struct {
    int unsigned qpsk[TRIBS][3];
    int unsigned outer[TRIBS][3];
    int unsigned sign[TRIBS][3];
    bit [CORES-1:0] erase;
  } quantizer_t;

  class front_reference;
    localparam int SILENT_LIMIT = 8;  // SILENT_EDGE of the specification

    // Configuration, constant between resets
    int ewma_shift;
    int ber_edge;
    int fault_level;
    int fault_enter;
    int fault_exit;

    longint ewma[TRIBS];
    bit [CORES-1:0] fault;
    int bad_run[CORES];
    int good_run[CORES];

    // Open group
    bit group_open;
    int group_clocks;
    int group_number;
    longint group_sum[TRIBS];
    int unsigned group_margin[TRIBS];
    int unsigned group_values;
    int group_factor[TRIBS];
    int latest_length;
    int taken;  // latest group whose fault state a set has taken

    // State after every closed group, by group number
    longint ewma_after[$][TRIBS];
    bit [CORES-1:0] fault_after[$];

    quantizer_t current;
    group_record_t closed[$];
    word_record_t expected[CORES][$];

    function new();
      reset();
    endfunction

    function void reset();
      foreach (ewma[trib]) ewma[trib] = 65536;
      fault = '0;
      foreach (bad_run[core]) begin
        bad_run[core]  = 0;
        good_run[core] = 0;
        expected[core].delete();
      end
      group_open = 0;
      group_clocks = 0;
      group_number = 0;
      latest_length = 0;
      taken = -1;
      ewma_after.delete();
      fault_after.delete();
      closed.delete();
      current = thresholds_for(0);
    endfunction

    static function int floored(int factor);
      return factor < 16 ? 16 : factor;
    endfunction

    static function int reciprocal(int factor);
      return int'($floor(16384.0 / real'(floored(factor)) + 0.5));
    endfunction

    static function int decision_error(int sample, bit qam);
      int level;
      if (!qam) level = sample >= 0 ? 64 : -64;
      else if (sample < -64) level = -96;
      else if (sample < 0) level = -32;
      else if (sample < 64) level = 32;
      else level = 96;
      return sample - level;
    endfunction

    // Set of a group from the state two groups back and the factors of the group before
    function quantizer_t thresholds_for(int group, int factor[TRIBS] = '{default: 64});
      quantizer_t set;
      for (int trib = 0; trib < TRIBS; trib++) begin
        longint state;
        longint sigma;
        int unsigned reference[3];
        state = group >= 2 ? ewma_after[group-2][trib] : 65536;
        sigma = (state * floored(factor[trib])) >> 14;
        if (sigma > 65535) sigma = 65535;
        set.qpsk[trib][0]  = sigma >> 5;
        set.qpsk[trib][1]  = sigma >> 4;
        set.qpsk[trib][2]  = sigma >> 3;
        set.outer[trib][0] = sigma >> 4;
        set.outer[trib][1] = sigma >> 3;
        set.outer[trib][2] = sigma >> 2;
        foreach (reference[level]) begin
          reference[level] = set.outer[trib][level];
          set.sign[trib][level] = reference[level] <= 64 ? reference[level] :
              (reference[level] >> 1) + 32;
        end
      end
      // Fault states of groups that no earlier set took count as well
      set.erase = '0;
      for (int closed_group = taken + 1; closed_group <= group - 2; closed_group++) begin
        set.erase |= fault_after[closed_group];
      end
      if (group - 2 > taken) taken = group - 2;
      return set;
    endfunction

    function void close_group();
      group_record_t record;
      bit [CORES-1:0] bad;
      bad = '0;
      for (int trib = 0; trib < TRIBS; trib++) begin
        longint mean;
        longint scaled;
        longint difference;
        mean   = group_sum[trib] >> 6;
        scaled = (mean * reciprocal(group_factor[trib])) >> 8;
        if (scaled > 65535) scaled = 65535;
        difference = (scaled << 8) - ewma[trib];
        ewma[trib] = ewma[trib] + (difference >>> ewma_shift);
        if (mean > fault_level) bad[trib/POLS] = 1;
        record.margin[trib] = group_margin[trib];
        record.ewma[trib]   = ewma[trib];
      end
      record.count   = group_values;
      record.entered = '0;
      for (int core = 0; core < CORES; core++) begin
        if (!fault[core]) begin
          good_run[core] = 0;
          if (bad[core]) begin
            bad_run[core]++;
            if (bad_run[core] >= fault_enter) begin
              fault[core] = 1;
              record.entered[core] = 1;
              bad_run[core] = 0;
            end
          end else begin
            bad_run[core] = 0;
          end
        end else begin
          bad_run[core] = 0;
          if (!bad[core]) begin
            good_run[core]++;
            if (good_run[core] >= fault_exit) begin
              fault[core] = 0;
              good_run[core] = 0;
            end
          end else begin
            good_run[core] = 0;
          end
        end
      end
      ewma_after.push_back(ewma);
      fault_after.push_back(fault);
      closed.push_back(record);
      latest_length = group_clocks;
      group_open = 0;
    endfunction

    static function soft_t quantize(int amplitude, bit hard, int unsigned thresholds[3]);
      int count;
      count = 0;
      foreach (thresholds[level]) if (amplitude >= thresholds[level]) count++;
      return {hard, 2'(count)};
    endfunction

    // Symbol values of both polarizations all below SILENT_LIMIT
    static function bit silent_word(bit qam, int core, int sample_i[CORES][LANES],
                                    int sample_q[CORES][LANES]);
      for (int lane = 0; lane < LANES; lane++) begin
        if (qam && lane % LANES_PER_POL >= LANES_PER_POL / 2) continue;
        if (sample_i[core][lane] >= SILENT_LIMIT || sample_i[core][lane] <= -SILENT_LIMIT ||
            sample_q[core][lane] >= SILENT_LIMIT || sample_q[core][lane] <= -SILENT_LIMIT) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // One valid clock at the ports. Samples are indexed [core][lane].
    function void take(longint cycle, bit strobe, int factor[TRIBS], bit qam,
                       bit [CORES-1:0] core_enable, int sample_i[CORES][LANES],
                       int sample_q[CORES][LANES]);
      if (strobe) begin
        if (group_open) close_group();
        if (group_number >= 1 && latest_length >= SET_CLOCKS) begin
          current = thresholds_for(group_number, group_factor);
        end
        group_open   = 1;
        group_clocks = 0;
        foreach (group_sum[trib]) begin
          group_sum[trib] = 0;
          group_margin[trib] = 0;
          group_factor[trib] = factor[trib];
        end
        group_values = 0;
        group_number++;
      end

      if (group_open) begin
        for (int trib = 0; trib < TRIBS; trib++) begin
          int core;
          int base;
          int values[VALUES];
          core = trib / POLS;
          base = (trib % POLS) * LANES_PER_POL;
          values = '{
              sample_i[core][base],
              sample_q[core][base],
              sample_i[core][base+LANES/8],
              sample_q[core][base+LANES/8]
          };
          foreach (values[index]) begin
            int error;
            error = decision_error(values[index], qam);
            group_sum[trib] += error * error;
            if ((values[index] < 0 ? -values[index] : values[index]) < ber_edge) begin
              group_margin[trib]++;
            end
          end
        end
        group_values += VALUES;
        group_clocks++;
        if (group_clocks == GROUP_CLOCKS) close_group();
      end

      for (int core = 0; core < CORES; core++) begin
        word_record_t word;
        if (!core_enable[core]) continue;
        word.cycle     = cycle;
        word.silent    = silent_word(qam, core, sample_i, sample_q);
        word.set_erase = current.erase[core];
        word.erased    = word.set_erase || word.silent;
        word.bits      = '0;
        if (!word.erased) begin
          for (int pol = 0; pol < POLS; pol++) begin
            int trib;
            trib = POLS * core + pol;
            for (int lane = 0; lane < LANES_PER_POL; lane++) begin
              int component_value[2];
              component_value = '{
                  sample_i[core][pol*LANES_PER_POL+lane],
                  sample_q[core][pol*LANES_PER_POL+lane]
              };
              foreach (component_value[component]) begin
                int value;
                int amplitude;
                value = component_value[component];
                amplitude = value < 0 ? -value : value;
                if (!qam) begin
                  word.bits[pol*TRIB_BITS+2*lane+component] =
                      quantize(amplitude, value < 0, current.qpsk[trib]);
                end else if (lane < LANES_PER_POL / 2) begin
                  int distance;
                  distance = amplitude >= 64 ? amplitude - 64 : 64 - amplitude;
                  word.bits[pol*TRIB_BITS+4*lane+2*component] =
                      quantize(amplitude, value < 0, current.sign[trib]);
                  word.bits[pol*TRIB_BITS+4*lane+2*component+1] =
                      quantize(distance, amplitude >= 64, current.outer[trib]);
                end
              end
            end
          end
        end
        expected[core].push_back(word);
      end
    endfunction

  endclass

endpackage
