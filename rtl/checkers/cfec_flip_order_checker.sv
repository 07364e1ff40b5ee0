// Assertions bound into the commit arbiter: no bit flipped twice by overlapping decodes.
module cfec_flip_order_checker
  import cfec_pkg::*;
#(
    localparam int PORT_W = $clog2(FLIP_PORTS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  advance,
    input logic [FLIP_PORTS-1:0] flip_valid,
    input slot_t [FLIP_PORTS-1:0] flip_slot,
    input row_t [FLIP_PORTS-1:0] flip_row,
    input row_t [FLIP_PORTS-1:0] flip_column,
    input logic [SYND_W-1:0]     choice        // free bits that pick the watched port
);

  // A decode read at slot t flips in the issue slot after slot t+11, so two
  // flips fewer than this many slots apart come from overlapping decodes
  localparam int COMMIT_DELAY = DECODE_DEPTH + 1;
  localparam int AGE_W = $clog2(COMMIT_DELAY + 1);

  // Values sampled before the first reset are not checked. The flag starts
  // from its declared value, since nothing resets it.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  // WATCHED POSITION
  // While no window is open, the watch follows a flipped port picked by the
  // free bits, or else the position those bits spell. A flip of the watched
  // position opens a window of COMMIT_DELAY slots, and any other flip of it in
  // that window comes from a decode whose read-to-commit window overlaps.
  logic                 watching;
  slot_t                watch_slot;
  row_t                 watch_row;
  row_t                 watch_column;
  logic [  AGE_W-1:0]   age;  // slots since the watched flip
  logic [PORT_W:0]      watched_ports;
  logic                 window_open;
  logic [ PORT_W-1:0]   picked;
  logic                 pick;

  assign picked = PORT_W'(choice[SYND_W-1:1]);
  assign pick = choice[0] && int'(picked) < FLIP_PORTS && flip_valid[picked];
  assign window_open = watching && age < AGE_W'(COMMIT_DELAY);

  always_comb begin
    watched_ports = '0;
    for (int port = 0; port < FLIP_PORTS; port++) begin
      watched_ports += (PORT_W + 1)'(flip_valid[port] && flip_slot[port] == watch_slot
          && flip_row[port] == watch_row && flip_column[port] == watch_column);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
      age      <= '0;
    end else if (watched_ports != '0) begin
      watching <= 1'b1;
      age      <= AGE_W'(advance);
    end else if (window_open) begin
      age <= age + AGE_W'(advance);
    end else if (pick) begin
      watching     <= 1'b1;
      watch_slot   <= flip_slot[picked];
      watch_row    <= flip_row[picked];
      watch_column <= flip_column[picked];
      age          <= AGE_W'(advance);
    end else begin
      watching     <= 1'b0;
      watch_slot   <= slot_t'(choice[SYND_W-1-:SLOT_W]);
      watch_row    <= row_t'(choice[2*ROW_W-1:ROW_W]);
      watch_column <= row_t'(choice[ROW_W-1:0]);
    end
  end

  a_one_flip_per_bit :
  assert property (@(posedge clk) !reset_seen || watched_ports <= (PORT_W + 1)'(1))
  else $error("slot %0d row %0d column %0d flipped by %0d ports in one clock", watch_slot,
              watch_row, watch_column, watched_ports);

  a_no_overlapping_flips :
  assert property (@(posedge clk) !reset_seen || !(window_open && watched_ports != '0))
  else $error("slot %0d row %0d column %0d flipped again %0d slots after its last flip",
              watch_slot, watch_row, watch_column, age);

endmodule

bind cfec_commit_arbiter cfec_flip_order_checker u_flip_order_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .advance    (issue.advance),
    .flip_valid (flips.valid),
    .flip_slot  (flips.slot),
    .flip_row   (flips.row),
    .flip_column(flips.column),
    .choice     (candidates[0].syndrome[0])
);
