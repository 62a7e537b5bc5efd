// Broadcast-set table. A set with a newly disabled way takes the lowest free
// entry or adds the way to its entry's mask, and a set that finds the table full
// turns on broadcast mode for the whole directory. Software clears an entry, the
// pipeline then rewrites the set's disabled ways as invalid, and only that
// rewrite frees the entry.

module lhn_dir_bcast
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ways found disabled by a lookup at D4
    input logic     update_valid,
    input set_t     update_set,
    input way_vec_t update_mask,

    // ways of a set already recorded, for the event at D3
    input  set_t     check_set,
    output way_vec_t check_mask,

    // software clears
    input logic                     clear_valid,
    input logic [BCAST_INDEX_W-1:0] clear_index,
    input logic                     global_clear,

    // rewrite of a cleared set through the pipeline, one at a time
    output logic     rewrite_valid,
    output set_t     rewrite_set,
    input  logic     rewrite_taken,
    output way_vec_t rewrite_mask,
    input  logic     rewrite_done,

    output bcast_entry_t [BCAST_SETS-1:0] table_entries,
    output logic                          global_mode,
    output logic                          overflow
);

  typedef logic [BCAST_SETS-1:0] bcast_vec_t;

  bcast_entry_t [BCAST_SETS-1:0] entry_q;
  bcast_vec_t                    clearing_q;
  bcast_vec_t                    issued_q;

  // Set match for updates and checks
  bcast_vec_t entry_valid;
  bcast_vec_t update_match;
  bcast_vec_t free_entries;
  logic       free_found;
  bcast_vec_t free_onehot;
  // verilator lint_off UNUSEDSIGNAL
  // the one-hot form is enough here
  logic [BCAST_INDEX_W-1:0] free_index;
  // verilator lint_on UNUSEDSIGNAL
  logic       allocate;
  logic       overflow_now;

  for (genvar index = 0; index < BCAST_SETS; index++) begin : gen_match
    assign entry_valid[index]  = entry_q[index].valid;
    assign update_match[index] = entry_q[index].valid && (entry_q[index].set == update_set);
  end

  assign free_entries = ~entry_valid;

  lhn_ffs #(
      .N(BCAST_SETS)
  ) u_free (
      .in    (free_entries),
      .found (free_found),
      .onehot(free_onehot),
      .index (free_index)
  );

  assign allocate     = update_valid && !(|update_match) && free_found;
  assign overflow_now = update_valid && !(|update_match) && !free_found;

  always_comb begin
    check_mask = '0;
    for (int index = 0; index < BCAST_SETS; index++) begin
      if (entry_q[index].valid && (entry_q[index].set == check_set)) begin
        check_mask |= entry_q[index].disabled;
      end
    end
  end

  // Table entries
  bcast_vec_t rewrite_onehot;
  bcast_vec_t done_onehot;

  assign done_onehot = rewrite_done ? issued_q : '0;

  for (genvar index = 0; index < BCAST_SETS; index++) begin : gen_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_q[index] <= '0;
      end else if (done_onehot[index]) begin
        entry_q[index] <= '0;
      end else if (update_valid && update_match[index]) begin
        entry_q[index].disabled <= entry_q[index].disabled | update_mask;
      end else if (allocate && free_onehot[index]) begin
        entry_q[index] <= '{valid: 1'b1, set: update_set, disabled: update_mask};
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clearing_q[index] <= 1'b0;
        issued_q[index]   <= 1'b0;
      end else begin
        if (done_onehot[index]) begin
          clearing_q[index] <= 1'b0;
        end else if (clear_valid && (clear_index == BCAST_INDEX_W'(index)) &&
                     entry_q[index].valid) begin
          clearing_q[index] <= 1'b1;
        end
        if (done_onehot[index] || (rewrite_taken && rewrite_onehot[index])) begin
          issued_q[index] <= !done_onehot[index];
        end
      end
    end
  end

  // One rewrite in the pipeline at a time, lowest entry first
  logic rewrite_found;
  // verilator lint_off UNUSEDSIGNAL
  // the one-hot form picks the entry
  logic [BCAST_INDEX_W-1:0] rewrite_index;
  // verilator lint_on UNUSEDSIGNAL

  lhn_ffs #(
      .N(BCAST_SETS)
  ) u_rewrite (
      .in    (clearing_q & ~issued_q),
      .found (rewrite_found),
      .onehot(rewrite_onehot),
      .index (rewrite_index)
  );

  assign rewrite_valid = rewrite_found && !(|issued_q);

  // The set to issue comes from the next pending entry, the mask from the one
  // in the pipeline.
  always_comb begin
    rewrite_set  = '0;
    rewrite_mask = '0;
    for (int index = 0; index < BCAST_SETS; index++) begin
      if (rewrite_onehot[index]) begin
        rewrite_set = entry_q[index].set;
      end
      if (issued_q[index]) begin
        rewrite_mask = entry_q[index].disabled;
      end
    end
  end

  // Broadcast mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_mode <= 1'b0;
    end else if (overflow_now || global_clear) begin
      global_mode <= overflow_now;
    end
  end

  assign overflow      = overflow_now && !global_mode;
  assign table_entries = entry_q;

endmodule
