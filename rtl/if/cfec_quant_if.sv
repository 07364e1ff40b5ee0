// Quantizer thresholds and erasure of one core, from the tracker to its combiner.
interface cfec_quant_if;
  import cfec_pkg::*;

  // Threshold k of polarization p compares against the sample amplitude
  logic [POLS-1:0][THRESHOLDS-1:0][THRESHOLD_W-1:0] qpsk_threshold;  // u, QPSK
  logic [POLS-1:0][THRESHOLDS-1:0][THRESHOLD_W-1:0] qam_outer_threshold;  // u, 16QAM b1
  logic [POLS-1:0][THRESHOLDS-1:0][THRESHOLD_W-1:0] qam_sign_threshold;  // v, 16QAM b0
  logic erase;  // core faulted, emit erasures

  modport source(output qpsk_threshold, qam_outer_threshold, qam_sign_threshold, erase);
  modport sink(input qpsk_threshold, qam_outer_threshold, qam_sign_threshold, erase);
endinterface
