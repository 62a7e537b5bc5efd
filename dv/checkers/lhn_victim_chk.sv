// Victim buffer invariants of lhn_victim. A shadow queue of full-buffer replays
// checks that every held entry goes to the oldest one.

// verilator lint_off UNUSEDSIGNAL
// the checker looks at a few fields of each struct
module lhn_victim_chk
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        dir_vic_alloc_valid,
    input vic_alloc_t  dir_vic_alloc,
    input logic        dir_trk_result_valid,
    input dir_result_t dir_trk_result,
    input logic        vic_snp_job_valid,
    input snp_job_t    vic_snp_job,
    input logic        snp_trk_done_valid,
    input snp_done_t   snp_trk_done,
    input logic        vic_axi_wr_valid,
    input logic        axi_vic_wr_ready,
    input axi_req_t    vic_axi_wr,
    input logic        axi_trk_wr_taken_valid,
    input owner_t      axi_trk_wr_taken_owner,
    input victim_vec_t vic_haz_retire,
    input logic        vic_trk_grant_valid,
    input trk_t        vic_trk_grant_id,

    // internals
    input victim_vec_t valid_q,
    input line_t       line_q       [VICTIMS],
    input victim_vec_t snoop_wait_q,
    input victim_vec_t write_req_q,
    input victim_vec_t write_wait_q,
    input victim_vec_t held_q,
    input owner_t      held_owner_q [VICTIMS],
    input victim_vec_t hold_onehot,
    input logic        replay_waiting,
    input trk_t        replay_head,
    input logic        trk_axi_wr_valid,
    input logic        write_valid_q,
    input logic        pick_victim,
    input victim_vec_t vic_lb_spoil,
    input victim_vec_t owned_q
);

  // verilator lint_off SYNCASYNCNET
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic owner_t owner_of(int index);
    return owner_t'(TRACKERS + index);
  endfunction

  // No line twice in the buffer
  logic line_twice;

  always_comb begin
    line_twice = 1'b0;
    for (int first = 0; first < VICTIMS; first++) begin
      for (int second = first + 1; second < VICTIMS; second++) begin
        line_twice |= valid_q[first] && valid_q[second] && (line_q[first] == line_q[second]);
      end
    end
  end

  one_entry_per_line :
  assert property (!line_twice)
  else $error("victim: one line in two victim entries");

  // Moves land in a free entry, or in the one held for the lookup's tracker,
  // and never carry a line the buffer already holds
  logic alloc_line_present;

  always_comb begin
    alloc_line_present = 1'b0;
    for (int index = 0; index < VICTIMS; index++) begin
      alloc_line_present |= valid_q[index] && (line_q[index] == dir_vic_alloc.line);
    end
  end

  alloc_of_free :
  assert property (dir_vic_alloc_valid |-> !valid_q[dir_vic_alloc.index])
  else $error("victim: move into busy entry %0d", dir_vic_alloc.index);

  alloc_line_new :
  assert property (dir_vic_alloc_valid |-> !alloc_line_present)
  else $error("victim: moved line %h is already in the buffer", dir_vic_alloc.line);

  alloc_state :
  assert property (dir_vic_alloc_valid |-> dir_vic_alloc.state inside {DIR_S, DIR_O})
  else $error("victim: moved an invalid entry");

  alloc_lost_no_recall :
  assert property (dir_vic_alloc_valid && dir_vic_alloc.lost |-> dir_vic_alloc.targets == '0)
  else $error("victim: lost line moved with snoop targets");

  alloc_held_by_owner :
  assert property (dir_vic_alloc_valid && held_q[dir_vic_alloc.index] |->
                   dir_trk_result_valid && dir_trk_result.owner ==
                   held_owner_q[dir_vic_alloc.index])
  else $error("victim: held entry %0d taken by another lookup", dir_vic_alloc.index);

  // Each entry is the head of its line until it retires: it keeps its snoop,
  // write and valid flags consistent
  for (genvar index = 0; index < VICTIMS; index++) begin : gen_entry
    flags_need_valid :
    assert property ((snoop_wait_q[index] || write_req_q[index] || write_wait_q[index]) |->
                     valid_q[index])
    else $error("victim: entry %0d busy while not valid", index);

    held_not_valid :
    assert property (held_q[index] |-> !valid_q[index])
    else $error("victim: entry %0d held while valid", index);

    retire_when_done :
    assert property (vic_haz_retire[index] |-> $past(
        valid_q[index] && !snoop_wait_q[index] && !write_req_q[index] && !write_wait_q[index]
    ))
    else $error("victim: entry %0d retired with work left", index);

    retire_frees :
    assert property (vic_haz_retire[index] |-> !valid_q[index])
    else $error("victim: entry %0d still valid after its retire", index);

    write_only_after_data :
    assert property (write_req_q[index] && !$past(write_req_q[index]) |->
                     $past(snp_trk_done_valid && snp_trk_done.owner == owner_of(index) &&
                           snp_trk_done.got_data) || $past(vic_lb_spoil[index]))
    else $error("victim: entry %0d writes memory without dirty data or a lost owner", index);

    spoil_owned :
    assert property (vic_lb_spoil[index] |-> valid_q[index] && owned_q[index])
    else $error("victim: entry %0d spoiled while not an owned victim", index);

    spoil_writes :
    assert property (vic_lb_spoil[index] |=> write_req_q[index])
    else $error("victim: spoiled entry %0d makes no memory write", index);

    taken_only_when_waiting :
    assert property (axi_trk_wr_taken_valid && axi_trk_wr_taken_owner == owner_of(index) |->
                     write_wait_q[index])
    else $error("victim: write of entry %0d taken that was not issued", index);

    done_only_when_waiting :
    assert property (snp_trk_done_valid && snp_trk_done.owner == owner_of(index) |->
                     snoop_wait_q[index])
    else $error("victim: snoop done for entry %0d that sent no job", index);

    entry_drains :
    assert property (valid_q[index] |-> ##[0:20000] !valid_q[index])
    else $error("victim: entry %0d never drained", index);
  end

  // Victim jobs and writes name victim home IDs and the entry's line
  job_owner :
  assert property (vic_snp_job_valid |-> int'(vic_snp_job.owner) >= TRACKERS &&
                   int'(vic_snp_job.owner) < OWNERS && vic_snp_job.targets != '0 &&
                   vic_snp_job.op inside {SNP_RECALL, SNP_INVALIDATE})
  else $error("victim: bad snoop job for owner %0d", vic_snp_job.owner);

  job_line :
  assert property (vic_snp_job_valid |-> vic_snp_job.line ==
                   line_q[int'(vic_snp_job.owner) - TRACKERS])
  else $error("victim: snoop job line differs from its entry");

  write_line :
  assert property (vic_axi_wr_valid && int'(vic_axi_wr.owner) >= TRACKERS |->
                   vic_axi_wr.line == line_q[int'(vic_axi_wr.owner) - TRACKERS] &&
                   valid_q[int'(vic_axi_wr.owner) - TRACKERS])
  else $error("victim: memory write of owner %0d for another line", vic_axi_wr.owner);

  // Victim and tracker writes take turns: while a victim write waits, the
  // tracker is not given two writes in a row
  logic tracker_went_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracker_went_q <= 1'b0;
    end else if (vic_axi_wr_valid && axi_vic_wr_ready) begin
      tracker_went_q <= !pick_victim && write_valid_q;
    end
  end

  writes_take_turns :
  assert property (vic_axi_wr_valid && axi_vic_wr_ready && tracker_went_q && write_valid_q |->
                   pick_victim)
  else $error("victim: tracker served twice while a victim write waited");

  write_stable :
  assert property (vic_axi_wr_valid && !axi_vic_wr_ready |=> vic_axi_wr_valid)
  else $error("victim: memory write dropped before it was taken");

  // A freed entry goes to the oldest full-buffer replay
  trk_t shadow_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q.delete();
    end else begin
      if (hold_onehot != '0 && shadow_q.size() != 0) begin
        void'(shadow_q.pop_front());
      end
      if (dir_trk_result_valid && dir_trk_result.replay &&
          dir_trk_result.replay_cause == REPLAY_VICTIM_FULL) begin
        shadow_q.push_back(trk_t'(dir_trk_result.owner));
      end
    end
  end

  hold_to_oldest :
  assert property (hold_onehot != '0 |-> shadow_q.size() != 0 && replay_head == shadow_q[0])
  else $error("victim: held entry not given to the oldest full-buffer replay");

  hold_when_waiting :
  assert property (replay_waiting && (~valid_q & ~held_q & ~(dir_vic_alloc_valid ?
                   victim_vec_t'(1) << dir_vic_alloc.index : '0)) != '0 |-> hold_onehot != '0)
  else $error("victim: free entry not held while a full-buffer replay waits");

  hold_one :
  assert property ($onehot0(hold_onehot))
  else $error("victim: two entries held in one cycle");

  grant_follows_hold :
  assert property (hold_onehot != '0 |=> vic_trk_grant_valid && vic_trk_grant_id == $past(
      replay_head
  ))
  else $error("victim: held entry without a grant to its tracker");

endmodule
// verilator lint_on UNUSEDSIGNAL
