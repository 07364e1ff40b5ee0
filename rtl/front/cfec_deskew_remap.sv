// Logical lane map of the deskew from the accepted core IDs, with the ID alarm.
module cfec_deskew_remap
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [CORES-1:0] core_enable,
    input logic [CORES-1:0] limit_enable,  // enables at the last read-side boundary

    input logic [CORES-1:0]      core_id_valid,  // accepted ID of a locked enabled lane
    input logic [CORES-1:0][1:0] core_id,

    output logic [CORES-1:0]      id_alarm,         // per physical lane
    output logic [CORES-1:0]      physical_mapped,  // physical lane serves a logical lane
    output logic [CORES-1:0]      logical_mapped,   // logical lane has a source
    output logic [CORES-1:0][1:0] logical_source    // physical lane of each logical lane
);

  // ID CHECK
  // A write side stops only when its last samples have been written, so a lane
  // of a core that was just disabled is masked here at once. The ID limit
  // moves only at the next boundary, because a lane keeps the ID it accepted
  // under the old core count until its aligner goes back to hunt.
  logic [CORES-1:0] id_known;
  logic [2:0] enabled_cores;
  logic [CORES-1:0] alarm_next;
  logic [CORES-1:0] mapped_next;
  logic [CORES-1:0] logical_next;
  logic [CORES-1:0][1:0] source_next;

  always_comb begin
    enabled_cores = '0;
    for (int physical = 0; physical < CORES; physical++) begin
      enabled_cores += 3'(limit_enable[physical]);
    end
    id_known = core_id_valid & core_enable;
    for (int physical = 0; physical < CORES; physical++) begin
      alarm_next[physical] = id_known[physical] && 3'(core_id[physical]) >= enabled_cores;
      for (int other = 0; other < CORES; other++) begin
        if (other != physical && id_known[physical] && id_known[other]
            && core_id[other] == core_id[physical]) begin
          alarm_next[physical] = 1'b1;
        end
      end
      mapped_next[physical] = id_known[physical] && !alarm_next[physical];
    end
  end

  // LOGICAL MAP
  always_comb begin
    logical_next = '0;
    source_next  = '0;
    for (int physical = 0; physical < CORES; physical++) begin
      if (mapped_next[physical]) begin
        logical_next[core_id[physical]] = 1'b1;
        source_next[core_id[physical]]  = 2'(physical);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      id_alarm <= '0;
      physical_mapped <= '0;
      logical_mapped <= '0;
      logical_source <= '0;
    end else begin
      id_alarm <= alarm_next;
      physical_mapped <= mapped_next;
      logical_mapped <= logical_next;
      logical_source <= source_next;
    end
  end

endmodule
