// Cover points of the core-fault hysteresis and the sample groups.
module cfec_cover_tracker
  import cfec_pkg::*;
#(
    parameter int RUN_W = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        close,
    input logic                        group_cut,
    input logic [CORES-1:0]            fault_latest,
    input logic [CORES-1:0]            fault_next,
    input logic [CORES-1:0]            bad_core,
    input logic [CORES-1:0][RUN_W-1:0] bad_run,
    input logic                        strobe,
    input logic                        set_load,
    input logic [CORES-1:0]            pending_taken
);

  logic [CORES-1:0] run_broken;
  logic             set_skipped;  // a strobe since the last set change kept the set

  always @(posedge clk) begin
    if (!rst_n || set_load) set_skipped <= 1'b0;
    else if (strobe) set_skipped <= 1'b1;
  end

  always_comb begin
    for (int core = 0; core < CORES; core++) begin
      run_broken[core] = !fault_latest[core] && bad_run[core] != '0 && !bad_core[core];
    end
  end

  c_fault_enter :
  cover property (@(posedge clk) rst_n && close && |(fault_next & ~fault_latest));

  c_fault_exit :
  cover property (@(posedge clk) rst_n && close && |(fault_latest & ~fault_next));

  c_fault_run_broken :
  cover property (@(posedge clk) rst_n && close && |run_broken);

  c_skipped_fault_erased :
  cover property (@(posedge clk) rst_n && set_load && set_skipped && |pending_taken);

  c_group_cut_by_strobe :
  cover property (@(posedge clk) rst_n && group_cut);

endmodule

bind cfec_tracker cfec_cover_tracker #(
    .RUN_W(RUN_W)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .close        (close_5),
    .group_cut    (closes_open_2),
    .fault_latest (fault_latest),
    .fault_next   (fault_next),
    .bad_core     (bad_core_5),
    .bad_run      (bad_run),
    .strobe       (in_valid && enh_strobe),
    .set_load     (set_load),
    .pending_taken(pending_taken)
);
