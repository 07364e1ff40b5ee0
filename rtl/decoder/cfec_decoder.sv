// Soft-aided sliding-window decoder of the braid code.
module cfec_decoder
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

           cfec_fill_if.sink                               fill,
           cfec_cfg_if.unit                                cfg,
           cfec_drain_if.source                            drain,
           cfec_block_if.source                            block,
    output logic                [   $clog2(ENGINES+1)-1:0] engine_decodes,  // per clock
    output logic                [$clog2(FLIP_PORTS+1)-1:0] flip_writes      // per clock
);

  cfec_issue_if issue ();
  cfec_store_ctrl_if store_control ();
  cfec_commit_if commit ();
  cfec_window_ctrl_if window_control ();
  cfec_rel_if rel ();
  cfec_flip_if flips ();
  cfec_candidate_if candidates[BANKS] ();

  synd_t [BANKS-1:0][ENGINE_LANES-1:0] read_syndromes;
  logic  [BANKS-1:0]                   bank_clock_enable;
  logic                                drain_first_group;

  assign drain_first_group = drain.valid && drain.row_group == '0;

  // SCHEDULE
  cfec_sched u_sched (
      .clk              (clk),
      .rst_n            (rst_n),
      .fill             (fill),
      .cfg              (cfg),
      .issue            (issue),
      .store_control    (store_control),
      .commit_flags     (commit),
      .window_control   (window_control),
      .drain_first_group(drain_first_group),
      .block            (block),
      .bank_clock_enable(bank_clock_enable)
  );

  // SYNDROMES AND WINDOW
  cfec_synd_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill          (fill),
      .issue         (issue),
      .control       (store_control),
      .commit        (commit),
      .read_syndromes(read_syndromes)
  );

  cfec_window u_window (
      .clk    (clk),
      .rst_n  (rst_n),
      .fill   (fill),
      .control(window_control),
      .issue  (issue),
      .rel    (rel),
      .flips  (flips),
      .drain  (drain)
  );

  // ENGINES
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    cfec_engine_bank u_bank (
        .clk         (clk),
        .rst_n       (rst_n),
        .clock_enable(bank_clock_enable[bank]),
        .issue       (issue),
        .bank_read   (issue.bank_read[bank]),
        .syndromes   (read_syndromes[bank]),
        .row_marks   (rel.row_marks[bank]),
        .col_marks   (rel.col_marks[bank]),
        .candidates  (candidates[bank])
    );
  end

  // ARBITRATION AND COMMIT
  cfec_commit_arbiter u_arbiter (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue         (issue),
      .candidates    (candidates),
      .flips         (flips),
      .commit        (commit),
      .engine_decodes(engine_decodes),
      .flip_writes   (flip_writes)
  );

endmodule
