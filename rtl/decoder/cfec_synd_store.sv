// Syndrome store of the eight pairs, kept equal to the window by XOR updates.
module cfec_synd_store
  import cfec_pkg::*;
(
    input logic clk,
    input logic rst_n,

           cfec_fill_if.sink                                      fill,
           cfec_issue_if.follower                                 issue,
           cfec_store_ctrl_if.store                               control,
           cfec_commit_if.store                                   commit,
    output synd_t                   [BANKS-1:0][ENGINE_LANES-1:0] read_syndromes
);

  localparam int PARTS = 2;

  synd_t [STORES-1:0][N-1:0] stores;
  logic [1:0][STORES-1:0][N-1:0] touched;  // per parity of the read slot

  // FILL CONTRIBUTIONS
  // Hard bits of a row land at positions N and up of its own entry, and each
  // bit lands at the position of its row in the entry of its column.
  synd_t [ROWS_PER_WRITE-1:0] row_syndromes;
  synd_t [N-1:0] column_syndromes;
  row_t [ROWS_PER_WRITE-1:0] fill_rows;

  always_comb begin
    for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
      fill_rows[offset] = row_t'(int'(fill.write_index) * ROWS_PER_WRITE + offset);
      row_syndromes[offset] = '0;
      for (int column = 0; column < N; column++) begin
        if (fill.rows[offset][column][SOFT_W-1]) begin
          row_syndromes[offset] ^= POSITION_SYNDROMES[N+column];
        end
      end
    end

    for (int column = 0; column < N; column++) begin
      column_syndromes[column] = '0;
      for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
        if (fill.rows[offset][column][SOFT_W-1]) begin
          column_syndromes[column] ^= POSITION_SYNDROMES[fill_rows[offset]];
        end
      end
    end
  end

  // COMMIT UPDATES
  // Each part of each bank sends its crossing updates to one store, and no two
  // banks send the same part to one store, so a store picks one group of ports
  // per part before the per-entry compare.
  synd_t [STORES-1:0][N-1:0] commit_update;
  logic  [STORES-1:0][N-1:0] commit_hit;

  always_comb begin
    for (int store = 0; store < STORES; store++) begin
      logic [ENGINE_LANES-1:0] own_valid;
      synd_t [ENGINE_LANES-1:0] own_syndrome;
      logic [PARTS-1:0][COMMIT_BUDGET-1:0] cross_valid;
      row_t [PARTS-1:0][COMMIT_BUDGET-1:0] cross_entry;
      synd_t [PARTS-1:0][COMMIT_BUDGET-1:0] cross_syndrome;

      commit_update[store] = '0;
      commit_hit[store] = '0;

      // Own updates of the bank reading this store
      own_valid = '0;
      own_syndrome = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (commit.own_store[bank] == store_t'(store)) begin
          own_valid |= commit.own_valid[bank];
          own_syndrome |= commit.own_syndrome[bank];
        end
      end

      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        int entry;
        entry = int'(commit.own_tile) * ENGINE_LANES + lane;
        if (own_valid[lane]) begin
          commit_update[store][entry] ^= own_syndrome[lane];
          commit_hit[store][entry] = 1'b1;
        end
      end

      // Crossing updates of the one group per part aimed at this store
      cross_valid = '0;
      cross_entry = '0;
      cross_syndrome = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int part = 0; part < PARTS; part++) begin
          if (commit.cross_store[flip_port(bank, part, 0)] == store_t'(store)) begin
            for (int index = 0; index < COMMIT_BUDGET; index++) begin
              cross_valid[part][index] |= commit.cross_valid[flip_port(bank, part, index)];
              cross_entry[part][index] |= commit.cross_entry[flip_port(bank, part, index)];
              cross_syndrome[part][index] |= commit.cross_syndrome[flip_port(bank, part, index)];
            end
          end
        end
      end

      for (int entry = 0; entry < N; entry++) begin
        for (int part = 0; part < PARTS; part++) begin
          for (int index = 0; index < COMMIT_BUDGET; index++) begin
            if (cross_valid[part][index] && cross_entry[part][index] == row_t'(entry)) begin
              commit_update[store][entry] ^= cross_syndrome[part][index];
              commit_hit[store][entry] = 1'b1;
            end
          end
        end
      end
    end
  end

  // STORE VIEW AND ZERO FLAGS
  // Reads and zero flags leave out the fill. A store never takes fill rows
  // while a bank reads it or the scheduler tests it.
  synd_t [STORES-1:0][N-1:0] visible;

  always_comb begin
    for (int store = 0; store < STORES; store++) begin
      visible[store] = stores[store] ^ commit_update[store];
      control.zero[store] = ~|visible[store];
    end
  end

  // STORE UPDATE
  always_ff @(posedge clk) begin
    for (int store = 0; store < STORES; store++) begin
      if (!rst_n) begin
        stores[store] <= '0;
      end else begin
        for (int entry = 0; entry < N; entry++) begin
          synd_t fill_update;
          fill_update = '0;
          if (fill.valid && control.accumulator_store == store_t'(store)) begin
            fill_update ^= column_syndromes[entry];
          end
          for (int offset = 0; offset < ROWS_PER_WRITE; offset++) begin
            if (fill.valid && control.leading_store == store_t'(store)
                && fill_rows[offset] == row_t'(entry)) begin
              fill_update ^= row_syndromes[offset];
            end
          end

          if (control.clear && control.clear_store == store_t'(store)) begin
            stores[store][entry] <= '0;
          end else begin
            stores[store][entry] <= visible[store][entry] ^ fill_update;
          end
        end
      end
    end
  end

  // TOUCHED FLAGS
  // A read clears the flag of its own parity, and an update that lands at the
  // same edge does not count for that read, since the read already saw it.
  // Updates set both parities, because two reads of an entry can be in flight.
  logic [STORES-1:0] store_read;
  logic [N-1:0] tile_entries;
  logic [1:0][STORES-1:0][N-1:0] touched_clear;

  always_comb begin
    store_read = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (issue.advance && issue.bank_read[bank]) begin
        store_read[issue.bank_store[bank]] = 1'b1;
      end
    end
    for (int entry = 0; entry < N; entry++) begin
      tile_entries[entry] = entry / ENGINE_LANES == int'(issue.tile);
    end
    for (int store = 0; store < STORES; store++) begin
      touched_clear[0][store] = (store_read[store] && !issue.slot_index[3]) ? tile_entries : '0;
      touched_clear[1][store] = (store_read[store] && issue.slot_index[3]) ? tile_entries : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int parity = 0; parity < 2; parity++) begin
      if (!rst_n) begin
        touched[parity] <= '0;
      end else begin
        touched[parity] <= (touched[parity] | commit_hit) & ~touched_clear[parity];
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < ENGINE_LANES; lane++) begin
        row_t entry;
        entry = row_t'(int'(commit.lookup_tile) * ENGINE_LANES + lane);
        commit.lookup_touched[bank][lane] =
            touched[commit.lookup_parity][commit.lookup_store[bank]][entry]
            || commit_hit[commit.lookup_store[bank]][entry];
      end
    end
  end

  // READ REGISTERS
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (issue.advance && issue.bank_read[bank]) begin
        for (int lane = 0; lane < ENGINE_LANES; lane++) begin
          read_syndromes[bank][lane] <=
              visible[issue.bank_store[bank]][int'(issue.tile)*ENGINE_LANES+lane];
        end
      end
    end
  end

endmodule
