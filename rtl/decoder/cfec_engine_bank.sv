// Engine lanes of one pair with the reliability check of their flips.
module cfec_engine_bank
  import cfec_pkg::*;
  import cfec_gf_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            clock_enable,
          cfec_issue_if.follower                           issue,
    input logic                                            bank_read,
    input synd_t                 [ENGINE_LANES-1:0]        syndromes,
    input logic                  [ENGINE_LANES-1:0][N-1:0] row_marks,
    input logic                  [ENGINE_LANES-1:0][N-1:0] col_marks,
          cfec_candidate_if.bank                           candidates
);

  localparam int TAG_STAGES = ENGINE_LATENCY;  // syndrome sample to engine output
  localparam int COLUMN_W = ROW_W;
  localparam int TILE_W = $clog2(TILES);
  localparam int SLOT_INDEX_W = $clog2(ISSUE_SLOTS);

  typedef struct packed {
    logic [TILE_W-1:0]       tile;
    logic [SLOT_INDEX_W-1:0] slot_index;
  } tag_t;

  // CLOCK GATE
  // The gate stays open while a read is in flight, so a scheduler enable that
  // drops right after the last read still lets the pipeline drain, and during
  // reset, so the valid flags are cleared.
  logic bank_clk;
  logic pipeline_busy;
  logic gate_enable;

  logic read_valid;  // read of slot t, during slot t+1
  tag_t read_tag;
  logic [TAG_STAGES-1:0] tag_valid;
  tag_t [TAG_STAGES-1:0] tag_pipe;
  logic output_valid;  // candidates hold a read

  assign pipeline_busy = read_valid || (|tag_valid) || output_valid;
  assign gate_enable   = clock_enable || pipeline_busy || !rst_n;

  cfec_clock_gate u_clock_gate (
      .clk        (clk),
      .enable     (gate_enable),
      .test_enable(1'b0),
      .gated_clk  (bank_clk)
  );

  // READ CAPTURE
  always_ff @(posedge bank_clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else if (issue.advance) begin
      read_valid <= bank_read;
    end
  end

  always_ff @(posedge bank_clk) begin
    if (issue.advance && bank_read) begin
      read_tag.tile <= issue.tile;
      read_tag.slot_index <= issue.slot_index;
    end
  end

  // TAGS AND SYNDROMES ALONGSIDE THE ENGINES
  // A lane's syndrome moves only while it is nonzero, so idle lanes do not
  // toggle.
  synd_t [TAG_STAGES-1:0][ENGINE_LANES-1:0] syndrome_pipe;
  logic [TAG_STAGES-1:0][ENGINE_LANES-1:0] lane_active;
  logic [ENGINE_LANES-1:0] read_active;

  always_comb begin
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      read_active[lane] = read_valid && (syndromes[lane] != '0);
    end
  end

  always_ff @(posedge bank_clk) begin
    if (!rst_n) begin
      tag_valid   <= '0;
      lane_active <= '0;
    end else if (issue.advance) begin
      tag_valid   <= {tag_valid[TAG_STAGES-2:0], read_valid};
      lane_active <= {lane_active[TAG_STAGES-2:0], read_active};
    end
  end

  always_ff @(posedge bank_clk) begin
    if (issue.advance && read_valid) begin
      tag_pipe[0] <= read_tag;
    end
    for (int stage = 1; stage < TAG_STAGES; stage++) begin
      if (issue.advance && tag_valid[stage-1]) begin
        tag_pipe[stage] <= tag_pipe[stage-1];
      end
    end
  end

  always_ff @(posedge bank_clk) begin
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      if (issue.advance && read_active[lane]) begin
        syndrome_pipe[0][lane] <= syndromes[lane];
      end
      for (int stage = 1; stage < TAG_STAGES; stage++) begin
        if (issue.advance && lane_active[stage-1][lane]) begin
          syndrome_pipe[stage][lane] <= syndrome_pipe[stage-1][lane];
        end
      end
    end
  end

  // ENGINES
  // Lane valids duplicate the tag pipeline, and the bank checker compares them
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ENGINE_LANES-1:0]      engine_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ENGINE_LANES-1:0]      engine_decoded;
  logic [ENGINE_LANES-1:0]      engine_accept;
  logic [ENGINE_LANES-1:0][1:0] engine_flip_valid;
  pos_t [ENGINE_LANES-1:0][1:0] engine_position;

  for (genvar lane = 0; lane < ENGINE_LANES; lane++) begin : g_lane
    cfec_bdd_engine u_engine (
        .clk           (bank_clk),
        .rst_n         (rst_n),
        .advance       (issue.advance),
        .in_valid      (read_valid),
        .in_syndrome   (syndromes[lane]),
        .out_valid     (engine_valid[lane]),
        .out_decoded   (engine_decoded[lane]),
        .out_accept    (engine_accept[lane]),
        .out_flip_valid(engine_flip_valid[lane]),
        .out_position  (engine_position[lane])
    );
  end

  // RELIABILITY RULE
  // Positions below N are the column part in W(b), the rest the row part in
  // W(b+1). The top position bit is always clear.
  logic [ENGINE_LANES-1:0][1:0] flip_marked;
  logic [ENGINE_LANES-1:0]      rejected;

  always_comb begin
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      for (int flip = 0; flip < 2; flip++) begin
        logic [COLUMN_W-1:0] offset;
        offset = engine_position[lane][flip][COLUMN_W-1:0];
        if (engine_position[lane][flip][COLUMN_W]) begin
          flip_marked[lane][flip] = row_marks[lane][offset];
        end else begin
          flip_marked[lane][flip] = col_marks[lane][offset];
        end
      end
      rejected[lane] = |(engine_flip_valid[lane] & flip_marked[lane]);
    end
  end

  // CANDIDATE REGISTER
  always_ff @(posedge bank_clk) begin
    if (!rst_n) begin
      output_valid <= 1'b0;
      candidates.valid <= '0;
      candidates.decoded <= '0;
      candidates.flip_valid <= '0;
    end else if (issue.advance) begin
      output_valid <= tag_valid[TAG_STAGES-1];
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        candidates.valid[lane] <= engine_accept[lane] && !rejected[lane];
        candidates.decoded[lane] <= engine_decoded[lane];
        candidates.flip_valid[lane] <= rejected[lane] ? 2'b00 : engine_flip_valid[lane];
      end
    end
  end

  always_ff @(posedge bank_clk) begin
    if (issue.advance && tag_valid[TAG_STAGES-1]) begin
      candidates.tile <= tag_pipe[TAG_STAGES-1].tile;
      candidates.read_slot <= tag_pipe[TAG_STAGES-1].slot_index;
    end
    for (int lane = 0; lane < ENGINE_LANES; lane++) begin
      if (issue.advance && engine_decoded[lane]) begin
        candidates.syndrome[lane] <= syndrome_pipe[TAG_STAGES-1][lane];
        candidates.position[lane] <= engine_position[lane];
      end
    end
  end

endmodule
