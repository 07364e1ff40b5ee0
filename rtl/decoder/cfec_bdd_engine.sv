// Pipelined t=2 bounded-distance decoder working on one syndrome per advance.
module cfec_bdd_engine
  import cfec_pkg::*;
  import cfec_gf_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        advance,
    input  logic        in_valid,
    input  synd_t       in_syndrome,
    output logic        out_valid,
    output logic        out_decoded,
    output logic        out_accept,
    output logic  [1:0] out_flip_valid,
    output pos_t  [1:0] out_position
);

  // Syndrome fields
  localparam int S1_LSB = 0;
  localparam int S3_LSB = M;
  localparam int PARITY_BIT = 2 * M;

  // Valid marks a lane that was read, active a read with a nonzero syndrome.
  // Data registers load only behind an active stage.
  logic [ENGINE_LATENCY-2:0] stage_valid;
  logic [ENGINE_LATENCY-2:0] stage_active;

  // LOGARITHMS OF S1 AND S3
  gf_t in_s1;
  gf_t in_s3;
  logic in_active;

  logic stage1_parity;
  logic stage1_s1_zero;
  logic stage1_s3_zero;
  log_t stage1_single_position;
  log_t stage1_neg_triple_log;
  log_t stage1_log_s3;

  assign in_s1 = in_syndrome[S1_LSB+:M];
  assign in_s3 = in_syndrome[S3_LSB+:M];
  assign in_active = in_valid && (in_syndrome != '0);

  always_ff @(posedge clk) begin
    if (advance && in_active) begin
      stage1_parity <= in_syndrome[PARITY_BIT];
      stage1_s1_zero <= (in_s1 == '0);
      stage1_s3_zero <= (in_s3 == '0);
      stage1_single_position <= LOCATOR_TABLE[in_s1].position;
      stage1_neg_triple_log <= LOCATOR_TABLE[in_s1].neg_triple_log;
      stage1_log_s3 <= LOG_TABLE[in_s3];
    end
  end

  // RATIO LOG
  // The index is log(S3/S1^3), or the spare code when S3 is zero.
  logic stage2_parity;
  logic stage2_s1_zero;
  logic stage2_s3_zero;
  log_t stage2_single_position;
  log_t stage2_ratio_index;

  always_ff @(posedge clk) begin
    if (advance && stage_active[0]) begin
      stage2_parity <= stage1_parity;
      stage2_s1_zero <= stage1_s1_zero;
      stage2_s3_zero <= stage1_s3_zero;
      stage2_single_position <= stage1_single_position;
      if (stage1_s3_zero) begin
        stage2_ratio_index <= log_t'(RATIO_OF_ZERO);
      end else begin
        stage2_ratio_index <= log_add(stage1_log_s3, stage1_neg_triple_log);
      end
    end
  end

  // QUADRATIC ROOTS
  logic stage3_parity;
  logic stage3_s1_zero;
  logic stage3_s3_zero;
  log_t stage3_single_position;
  root_entry_t stage3_roots;

  always_ff @(posedge clk) begin
    if (advance && stage_active[1]) begin
      stage3_parity <= stage2_parity;
      stage3_s1_zero <= stage2_s1_zero;
      stage3_s3_zero <= stage2_s3_zero;
      stage3_single_position <= stage2_single_position;
      stage3_roots <= ROOT_TABLE[stage2_ratio_index];
    end
  end

  // ROOT POSITIONS
  // The position of S1*y is the position of S1 minus log y.
  logic stage4_parity;
  logic stage4_s1_zero;
  logic stage4_s3_zero;
  logic stage4_single;
  logic stage4_solvable;
  log_t stage4_single_position;
  log_t stage4_root0_position;
  log_t stage4_root1_position;

  always_ff @(posedge clk) begin
    if (advance && stage_active[2]) begin
      stage4_parity <= stage3_parity;
      stage4_s1_zero <= stage3_s1_zero;
      stage4_s3_zero <= stage3_s3_zero;
      stage4_single <= stage3_roots.single;
      stage4_solvable <= stage3_roots.solvable;
      stage4_single_position <= stage3_single_position;
      stage4_root0_position <= log_add(stage3_single_position, stage3_roots.neg_log_root0);
      stage4_root1_position <= log_add(stage3_single_position, stage3_roots.neg_log_root1);
    end
  end

  // DECISION TABLE
  logic       decision_accept;
  logic [1:0] decision_flip_valid;
  pos_t [1:0] decision_position;

  always_comb begin
    decision_accept = 1'b0;
    decision_flip_valid = 2'b00;
    decision_position[0] = pos_t'(stage4_single_position);
    decision_position[1] = pos_t'(PARITY_POSITION);

    if (stage4_s1_zero) begin
      // An active stage with S1 = S3 = 0 has P = 1
      if (stage4_s3_zero) begin
        decision_accept = 1'b1;
        decision_flip_valid = 2'b01;
        decision_position[0] = pos_t'(PARITY_POSITION);
      end
    end else if (stage4_single) begin
      decision_accept = 1'b1;
      decision_flip_valid = stage4_parity ? 2'b01 : 2'b11;
    end else if (!stage4_parity && stage4_solvable) begin
      decision_accept = 1'b1;
      decision_flip_valid = 2'b11;
      decision_position[0] = pos_t'(stage4_root0_position);
      decision_position[1] = pos_t'(stage4_root1_position);
    end
  end

  logic       stage5_accept;
  logic [1:0] stage5_flip_valid;
  pos_t [1:0] stage5_position;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage5_accept <= 1'b0;
      stage5_flip_valid <= 2'b00;
    end else if (advance) begin
      stage5_accept <= stage_active[3] && decision_accept;
      stage5_flip_valid <= stage_active[3] ? decision_flip_valid : 2'b00;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && stage_active[3]) begin
      stage5_position <= decision_position;
    end
  end

  // FLIP ORDER
  // Two flips leave in increasing position order.
  logic swap;

  assign swap = stage5_flip_valid[1] && (stage5_position[0] > stage5_position[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_decoded <= 1'b0;
      out_accept <= 1'b0;
      out_flip_valid <= 2'b00;
    end else if (advance) begin
      out_valid <= stage_valid[ENGINE_LATENCY-2];
      out_decoded <= stage_active[ENGINE_LATENCY-2];
      out_accept <= stage5_accept;
      out_flip_valid <= stage5_flip_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && stage_active[ENGINE_LATENCY-2]) begin
      out_position[0] <= swap ? stage5_position[1] : stage5_position[0];
      out_position[1] <= swap ? stage5_position[0] : stage5_position[1];
    end
  end

  // STAGE FLAGS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= '0;
      stage_active <= '0;
    end else if (advance) begin
      stage_valid  <= {stage_valid[ENGINE_LATENCY-3:0], in_valid};
      stage_active <= {stage_active[ENGINE_LATENCY-3:0], in_active};
    end
  end

endmodule
