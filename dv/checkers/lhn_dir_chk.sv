// Directory pipeline checker

// verilator lint_off UNUSEDSIGNAL
// the checker looks at a few fields of each struct
module lhn_dir_chk
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    dir_init_done,
    input logic                    trk_dir_lookup_valid,
    input logic                    dir_trk_lookup_ready,
    input dir_lookup_t             trk_dir_lookup,
    input logic        [BANKS-1:0] dir_trk_bank_free,
    input logic                    dir_trk_result_valid,
    input dir_result_t             dir_trk_result,
    input logic                    dir_snp_job_valid,
    input snp_job_t                dir_snp_job,
    input logic                    dir_ras_evt_valid,
    input evt_t                    dir_ras_evt,

    // victim buffer and broadcast sets
    input victim_vec_t                vic_dir_valid,
    input line_t       [VICTIMS-1:0]  vic_dir_line,
    input victim_vec_t                vic_dir_free,
    input logic                       vic_dir_waiting,
    input victim_vec_t                vic_dir_held,
    input owner_t      [VICTIMS-1:0]  vic_dir_held_owner,
    input logic                       dir_vic_alloc_valid,
    input vic_alloc_t                 dir_vic_alloc,
    input bcast_entry_t [BCAST_SETS-1:0] dir_ras_bcast,
    input logic                       dir_ras_global_bcast,

    // internals
    input logic       fire_d0,
    input logic       lookup_fire_d0,
    input way_vec_t   busy_in_d3,
    input logic       read_d0,
    input logic [3:0] ahead_d0,
    input logic       valid_d1,
    input logic       valid_d2,
    input logic       valid_d3,
    input logic       valid_d4,
    input logic       write_d4,
    input logic       superseded_d4,
    input logic [BANKS-1:0] bank_write_d4,
    input set_t       set_d1,
    input set_t       set_d2,
    input set_t       set_d3,
    input set_t       set_d4
);

  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  bank_t lookup_bank;

  assign lookup_bank = set_bank(line_set(trk_dir_lookup.line));

  // Nothing moves before the init walk ends, and it ends once
  idle_in_init :
  assert property (!dir_init_done |-> dir_trk_bank_free == '0 && !dir_trk_result_valid &&
                   !dir_snp_job_valid && !dir_ras_evt_valid)
  else $error("dir: activity before the init walk ended");

  init_done_stays :
  assert property (dir_init_done |=> dir_init_done)
  else $error("dir: dir_init_done fell");

  // The tracker offers only lookups of a free bank, and those are always taken
  lookup_bank_free :
  assert property (trk_dir_lookup_valid |-> dir_trk_bank_free[lookup_bank] && dir_trk_lookup_ready)
  else $error("dir: lookup offered for a busy bank");

  ready_only_free :
  assert property (dir_trk_lookup_ready |-> dir_trk_bank_free[lookup_bank])
  else $error("dir: ready for a busy bank");

  // Fixed latency, in order
  result_after_lookup :
  assert property (lookup_fire_d0 |-> ##4 dir_trk_result_valid && dir_trk_result.owner == $past(
      trk_dir_lookup.owner, 4
  ) && dir_trk_result.set == $past(
      line_set(trk_dir_lookup.line), 4
  ))
  else $error("dir: result missing or out of order");

  result_from_lookup :
  assert property (dir_trk_result_valid |-> $past(lookup_fire_d0, 4))
  else $error("dir: result without a lookup");

  // Result fields
  replay_has_cause :
  assert property (dir_trk_result_valid |->
                   dir_trk_result.replay == (dir_trk_result.replay_cause != REPLAY_NONE))
  else $error("dir: replay and cause disagree");

  replay_does_nothing :
  assert property (dir_trk_result_valid && dir_trk_result.replay |->
                   !dir_trk_result.way_valid && !dir_trk_result.snoop &&
                   !dir_trk_result.mem_read && !dir_trk_result.send_data &&
                   !dir_trk_result.stale)
  else $error("dir: replay with an action");

  // Snoop jobs come with their result
  job_with_result :
  assert property (dir_snp_job_valid |-> dir_trk_result_valid && dir_trk_result.snoop &&
                   dir_snp_job.owner == dir_trk_result.owner && dir_snp_job.op == dir_trk_result.snoop_op)
  else $error("dir: snoop job without its result");

  result_with_job :
  assert property (dir_trk_result_valid && dir_trk_result.snoop |-> dir_snp_job_valid)
  else $error("dir: snoop result without a job");

  job_has_targets :
  assert property (dir_snp_job_valid |-> dir_snp_job.targets != '0)
  else $error("dir: snoop job without targets");

  forward_one_target :
  assert property (dir_snp_job_valid && dir_snp_job.op inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE} |->
                   $onehot(
      dir_snp_job.targets
  ) && !dir_snp_job.targets[dir_snp_job.fwd_agent])
  else $error("dir: forward to other than one owner");

  event_with_result :
  assert property (dir_ras_evt_valid && dir_ras_evt.kind != EVT_BCAST_OVERFLOW |->
                   dir_trk_result_valid)
  else $error("dir: event without a lookup");

  // Victim moves: with a result that takes the way, into an entry the lookup
  // was allowed to take, never out of a busy way
  line_t lookup_line_d4;

  assign lookup_line_d4 = $past(trk_dir_lookup.line, 4);

  move_with_result :
  assert property (dir_vic_alloc_valid |-> dir_trk_result_valid && !dir_trk_result.replay &&
                   dir_trk_result.way_valid && dir_vic_alloc.state inside {DIR_S, DIR_O})
  else $error("dir: victim move without a result that takes the way");

  victim_vec_t free_q;
  logic        waiting_q;
  victim_vec_t held_q;
  owner_t      held_owner_q [VICTIMS];

  always_ff @(posedge clk) begin
    free_q    <= vic_dir_free;
    waiting_q <= vic_dir_waiting;
    held_q    <= vic_dir_held;
    for (int index = 0; index < VICTIMS; index++) begin
      held_owner_q[index] <= vic_dir_held_owner[index];
    end
  end

  move_into_available :
  assert property (dir_vic_alloc_valid |->
                   (free_q[dir_vic_alloc.index] && !waiting_q) ||
                   (held_q[dir_vic_alloc.index] &&
                    held_owner_q[dir_vic_alloc.index] == dir_trk_result.owner))
  else $error("dir: victim moved into entry %0d that was not available", dir_vic_alloc.index);

  move_not_twice :
  assert property (dir_vic_alloc_valid && $past(dir_vic_alloc_valid) |->
                   dir_vic_alloc.index != $past(dir_vic_alloc.index))
  else $error("dir: two victims moved into entry %0d", dir_vic_alloc.index);

  way_vec_t busy_q;

  always_ff @(posedge clk) begin
    busy_q <= busy_in_d3;
  end

  move_not_busy :
  assert property (dir_vic_alloc_valid |-> !busy_q[dir_trk_result.way])
  else $error("dir: victim taken from busy way %0d", dir_trk_result.way);

  move_same_set :
  assert property (dir_vic_alloc_valid |-> line_set(dir_vic_alloc.line) == dir_trk_result.set)
  else $error("dir: victim line of another set");

  // One live entry per line: a lookup that takes a way never names a line held
  // by the victim buffer
  logic line_in_victim_d4;

  always_comb begin
    line_in_victim_d4 = 1'b0;
    for (int index = 0; index < VICTIMS; index++) begin
      line_in_victim_d4 |= vic_dir_valid[index] && (vic_dir_line[index] == lookup_line_d4);
    end
  end

  no_entry_for_victim_line :
  assert property (dir_trk_result_valid && line_in_victim_d4 |-> dir_trk_result.replay &&
                   dir_trk_result.replay_cause == REPLAY_IN_VICTIM)
  else $error("dir: lookup of line %h acted while the line is in the victim buffer",
              lookup_line_d4);

  // Broadcast-set table: one entry per set, valid entries have a disabled way
  logic table_twice;

  always_comb begin
    table_twice = 1'b0;
    for (int first = 0; first < BCAST_SETS; first++) begin
      for (int second = first + 1; second < BCAST_SETS; second++) begin
        table_twice |= dir_ras_bcast[first].valid && dir_ras_bcast[second].valid &&
            dir_ras_bcast[first].set == dir_ras_bcast[second].set;
      end
    end
  end

  table_one_entry_per_set :
  assert property (!table_twice)
  else $error("dir: a set twice in the broadcast-set table");

  for (genvar index = 0; index < BCAST_SETS; index++) begin : gen_table
    table_entry_has_way :
    assert property (dir_ras_bcast[index].valid |-> dir_ras_bcast[index].disabled != '0)
    else $error("dir: broadcast-set entry %0d without a disabled way", index);
  end

  logic table_full;

  always_comb begin
    table_full = 1'b1;
    for (int index = 0; index < BCAST_SETS; index++) begin
      table_full &= dir_ras_bcast[index].valid;
    end
  end

  global_only_when_full :
  assert property ($rose(dir_ras_global_bcast) |-> $past(table_full))
  else $error("dir: broadcast mode with a free table entry");

  // RAM port: a read never meets the write slot of its bank, and a row is never
  // read while a newer version of it waits to be written
  read_not_stale :
  assert property (read_d0 && ahead_d0[3] |-> !write_d4)
  else $error("dir: read of a row with a pending write");

  read_without_ahead :
  assert property (read_d0 |-> ahead_d0[2:0] == '0)
  else $error("dir: read of a set that is in flight");

  // A lookup that leaves its write has a younger one of its set behind it
  superseded_has_successor :
  assert property (valid_d4 && superseded_d4 |-> (valid_d3 && set_d3 == set_d4) ||
                   (valid_d2 && set_d2 == set_d4) || (valid_d1 && set_d1 == set_d4))
  else $error("dir: row write dropped without a successor");

  // The registered bank mask names exactly the bank that D4 writes
  logic [BANKS-1:0] bank_write_expected;

  always_comb begin
    bank_write_expected = '0;
    if (valid_d4 && write_d4 && !superseded_d4) begin
      bank_write_expected[set_bank(set_d4)] = 1'b1;
    end
  end

  bank_write_mask :
  assert property (bank_write_d4 == bank_write_expected)
  else $error("dir: bank write mask %b, but D4 writes %b", bank_write_d4, bank_write_expected);

  pipeline_known :
  assert property (!$isunknown(
      {
        valid_d1,
        valid_d2,
        valid_d3,
        valid_d4,
        dir_trk_result_valid,
        dir_snp_job_valid,
        dir_ras_evt_valid,
        dir_trk_lookup_ready
      }
  ))
  else $error("dir: control unknown");

endmodule
// verilator lint_on UNUSEDSIGNAL
