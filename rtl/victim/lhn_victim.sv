// Directory victim engine and its eight-entry victim buffer.
// The directory moves an evicted entry here at D4. The entry sends its snoop job
// (invalidate every sharer, or recall the owner) a cycle later, writes dirty data
// from its victim line to memory, and frees once the memory port has taken the
// write. Until then it is the head of its line. An owned line whose owner is
// quarantined, at the move or during the recall, and a line whose snoop data lost a
// beat, are written whole and poisoned.
// Entries drain independently, one retire per cycle. Lookups replayed for a full
// buffer queue here in order, and every entry that frees while one waits is held
// for the oldest.

module lhn_victim
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // directory
    input  logic                       dir_vic_alloc_valid,
    input  vic_alloc_t                 dir_vic_alloc,
    input  agent_t                     dir_vic_alloc_agent,
    input  logic                       dir_trk_result_valid,
    input  dir_result_t                dir_trk_result,
    output victim_vec_t                vic_dir_valid,
    output line_t       [VICTIMS-1:0]  vic_dir_line,
    output victim_vec_t                vic_dir_free,
    output logic                       vic_dir_waiting,
    output victim_vec_t                vic_dir_held,
    output owner_t      [VICTIMS-1:0]  vic_dir_held_owner,

    // snoop unit
    output logic      vic_snp_job_valid,
    output snp_job_t  vic_snp_job,
    input  logic      snp_trk_done_valid,
    input  snp_done_t snp_trk_done,

    // line buffers
    output logic        vic_lb_clear_valid,
    output owner_t      vic_lb_clear_line,
    output victim_vec_t vic_lb_spoil,

    // memory writes, shared with the tracker
    input  logic     trk_axi_wr_valid,
    output logic     vic_trk_wr_ready,
    input  axi_req_t trk_axi_wr,
    output logic     vic_axi_wr_valid,
    input  logic     axi_vic_wr_ready,
    output axi_req_t vic_axi_wr,
    input  logic     axi_trk_wr_taken_valid,
    input  owner_t   axi_trk_wr_taken_owner,

    // line order and replays
    output logic        vic_haz_alloc_valid,
    output victim_t     vic_haz_alloc_index,
    output line_t       vic_haz_alloc_line,
    output victim_vec_t vic_haz_retire,
    output logic        vic_trk_wake_valid,
    output set_t        vic_trk_wake_set,
    output logic        vic_trk_grant_valid,
    output trk_t        vic_trk_grant_id,

    output logic       vic_ras_evt_valid,
    output evt_t       vic_ras_evt,
    output evt_count_t vic_ras_evt_count
);

  localparam int REPLAY_COUNT_W = $clog2(TRACKERS + 1);

  function automatic owner_t victim_owner(victim_t index);
    return owner_t'(TRACKERS) + owner_t'(index);
  endfunction

  // Entry state
  victim_vec_t valid_q;
  line_t       line_q        [VICTIMS];
  victim_vec_t snoop_wait_q;
  victim_vec_t write_req_q;
  victim_vec_t write_wait_q;
  victim_vec_t held_q;
  owner_t      held_owner_q  [VICTIMS];
  victim_vec_t owned_q;

  victim_vec_t alloc_onehot;
  victim_vec_t done_onehot;
  victim_vec_t taken_onehot;
  victim_vec_t write_grant;
  victim_vec_t retire_grant;
  victim_vec_t retire_ready;
  victim_vec_t result_owner_match;
  victim_vec_t release_now;
  victim_vec_t hold_onehot;
  logic        hold_now;
  logic        hold_now_found;
  victim_vec_t hold_pick;
  logic        job_valid_q;
  logic        lost_start_q;
  victim_t     job_index_q;
  victim_vec_t start_onehot;
  victim_vec_t spoil_onehot;
  trk_t        replay_head;
  victim_vec_t write_grant_arb;

  assign alloc_onehot = dir_vic_alloc_valid ? victim_vec_t'(1) << dir_vic_alloc.index : '0;
  assign done_onehot  = snp_trk_done_valid ? owner_victim(snp_trk_done.owner) : '0;
  assign taken_onehot = axi_trk_wr_taken_valid ? owner_victim(axi_trk_wr_taken_owner) : '0;

  // The entry made in the previous cycle, still sending its job or its spoil
  assign start_onehot = (job_valid_q || lost_start_q) ? victim_vec_t'(1) << job_index_q : '0;

  // Lines whose dirty copy may be gone: a lost line at the move, a lost recall, or
  // a lost snoop that brought data. The spoil comes a cycle after the move, because
  // the victim line's clear would win over it.
  assign spoil_onehot = (lost_start_q ? start_onehot : '0) |
      (snp_trk_done.lost ? done_onehot & (owned_q | {VICTIMS{snp_trk_done.got_data}}) : '0);

  // A held entry is released by its owner's next result unless that lookup
  // took it.
  for (genvar index = 0; index < VICTIMS; index++) begin : gen_release
    assign result_owner_match[index] = dir_trk_result_valid && held_q[index] &&
        (held_owner_q[index] == dir_trk_result.owner);
    assign release_now[index] = result_owner_match[index] && !alloc_onehot[index];
  end

  for (genvar index = 0; index < VICTIMS; index++) begin : gen_entry
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[index]      <= 1'b0;
        snoop_wait_q[index] <= 1'b0;
        write_req_q[index]  <= 1'b0;
        write_wait_q[index] <= 1'b0;
      end else begin
        if (alloc_onehot[index] || retire_grant[index]) begin
          valid_q[index] <= alloc_onehot[index];
        end
        if (alloc_onehot[index] || done_onehot[index]) begin
          snoop_wait_q[index] <= alloc_onehot[index] && (dir_vic_alloc.targets != '0);
        end
        if ((done_onehot[index] && snp_trk_done.got_data) || spoil_onehot[index] ||
            write_grant[index]) begin
          write_req_q[index] <= !write_grant[index];
        end
        if (write_grant[index] || taken_onehot[index]) begin
          write_wait_q[index] <= write_grant[index];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_onehot[index]) begin
        line_q[index]  <= dir_vic_alloc.line;
        owned_q[index] <= dir_vic_alloc.state == DIR_O;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[index] <= 1'b0;
      end else if (hold_onehot[index] || result_owner_match[index]) begin
        held_q[index] <= hold_onehot[index];
      end
    end

    always_ff @(posedge clk) begin
      if (hold_onehot[index]) begin
        held_owner_q[index] <= owner_t'(replay_head);
      end
    end

    assign retire_ready[index] = valid_q[index] && !snoop_wait_q[index] && !write_req_q[index] &&
        !write_wait_q[index] && !start_onehot[index];
  end

  // A release needs no action beyond clearing the hold, and only the owner,
  // replay fields and data flag of the results are looked at.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{release_now, dir_trk_result, snp_trk_done};
  // verilator lint_on UNUSEDSIGNAL

  // Snoop job, one cycle after the move
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q  <= 1'b0;
      lost_start_q <= 1'b0;
    end else begin
      job_valid_q  <= dir_vic_alloc_valid && (dir_vic_alloc.targets != '0);
      lost_start_q <= dir_vic_alloc_valid && dir_vic_alloc.lost;
    end
  end

  always_ff @(posedge clk) begin
    if (dir_vic_alloc_valid) begin
      job_index_q       <= dir_vic_alloc.index;
      vic_snp_job.owner <= victim_owner(dir_vic_alloc.index);
      vic_snp_job.op    <= (dir_vic_alloc.state == DIR_O) ? SNP_RECALL : SNP_INVALIDATE;
      vic_snp_job.targets   <= dir_vic_alloc.targets;
      vic_snp_job.fwd_agent <= '0;
      vic_snp_job.fwd_txn   <= '0;
      vic_snp_job.line      <= dir_vic_alloc.line;
    end
  end

  assign vic_snp_job_valid = job_valid_q;

  // Victim line cleared for the new entry, before any snoop data can arrive
  assign vic_lb_clear_valid = dir_vic_alloc_valid;
  assign vic_lb_clear_line  = victim_owner(dir_vic_alloc.index);

  // Spoiled victim lines are written with every byte and both beats poisoned
  assign vic_lb_spoil = spoil_onehot;

  // Memory writes
  // One victim write waits in a register and takes turns with the tracker's. A
  // write offered and not taken stays selected, so the port sees it unchanged.
  logic     offer_stall_q;
  logic     offer_victim_q;
  logic     write_pick_valid;
  victim_t  write_pick_index;
  logic     write_valid_q;
  axi_req_t write_q;
  logic     write_load;
  logic     victim_turn_q;
  logic     pick_victim;

  lhn_rr_arb #(
      .N(VICTIMS)
  ) u_write_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (write_req_q),
      .advance    (write_load),
      .grant      (write_grant_arb),
      .grant_index(write_pick_index),
      .grant_valid(write_pick_valid)
  );

  assign pick_victim      = offer_stall_q ? offer_victim_q :
      write_valid_q && (!trk_axi_wr_valid || victim_turn_q);
  assign vic_axi_wr_valid = trk_axi_wr_valid || write_valid_q;
  assign vic_axi_wr       = pick_victim ? write_q : trk_axi_wr;
  assign vic_trk_wr_ready = axi_vic_wr_ready && !pick_victim;
  assign write_load       = write_pick_valid && (!write_valid_q || (pick_victim && axi_vic_wr_ready));
  assign write_grant      = write_load ? write_grant_arb : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
      victim_turn_q <= 1'b0;
    end else begin
      if (write_load || (pick_victim && axi_vic_wr_ready)) begin
        write_valid_q <= write_load;
      end
      if (vic_axi_wr_valid && axi_vic_wr_ready) begin
        victim_turn_q <= !pick_victim;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_stall_q  <= 1'b0;
      offer_victim_q <= 1'b0;
    end else begin
      offer_stall_q  <= vic_axi_wr_valid && !axi_vic_wr_ready;
      offer_victim_q <= pick_victim;
    end
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      write_q.owner <= victim_owner(write_pick_index);
      write_q.line  <= line_q[write_pick_index];
    end
  end

  // Retire, one per cycle
  // verilator lint_off UNUSEDSIGNAL
  // the one-hot grant is used
  victim_t retire_index;
  // verilator lint_on UNUSEDSIGNAL
  logic    retire_valid;

  lhn_rr_arb #(
      .N(VICTIMS)
  ) u_retire_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (retire_ready),
      .advance    (1'b1),
      .grant      (retire_grant),
      .grant_index(retire_index),
      .grant_valid(retire_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_haz_retire     <= '0;
      vic_trk_wake_valid <= 1'b0;
    end else begin
      vic_haz_retire     <= retire_grant;
      vic_trk_wake_valid <= retire_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_valid) begin
      vic_trk_wake_set <= line_set(line_q[retire_index]);
    end
  end

  // Full-buffer replays, oldest first
  logic                      replay_push;
  logic                      replay_waiting;
  // verilator lint_off UNUSEDSIGNAL
  // a tracker is queued at most once, so the queue never fills
  logic                      replay_push_ready;
  logic [REPLAY_COUNT_W-1:0] replay_count;
  // verilator lint_on UNUSEDSIGNAL
  victim_vec_t               hold_candidates;
  // verilator lint_off UNUSEDSIGNAL
  // the one-hot form is used
  victim_t                   hold_index;
  // verilator lint_on UNUSEDSIGNAL

  assign replay_push = dir_trk_result_valid && dir_trk_result.replay &&
      (dir_trk_result.replay_cause == REPLAY_VICTIM_FULL);

  lhn_fifo #(
      .WIDTH(TRK_W),
      .DEPTH(TRACKERS)
  ) u_replay_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(replay_push),
      .push_ready(replay_push_ready),
      .push_data (trk_t'(dir_trk_result.owner)),
      .pop_valid (replay_waiting),
      .pop_ready (hold_now),
      .pop_data  (replay_head),
      .count     (replay_count)
  );

  // The entry that the lookup in D4 takes is still free in the flops.
  assign hold_candidates = ~valid_q & ~held_q & ~alloc_onehot;

  lhn_ffs #(
      .N(VICTIMS)
  ) u_hold (
      .in    (hold_candidates),
      .found (hold_now_found),
      .onehot(hold_pick),
      .index (hold_index)
  );

  assign hold_now    = replay_waiting && hold_now_found;
  assign hold_onehot = hold_now ? hold_pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_trk_grant_valid <= 1'b0;
    end else begin
      vic_trk_grant_valid <= hold_now;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_now) begin
      vic_trk_grant_id <= replay_head;
    end
  end

  // Directory view
  assign vic_dir_valid   = valid_q;
  assign vic_dir_free    = ~valid_q & ~held_q;
  assign vic_dir_waiting = replay_waiting;
  assign vic_dir_held    = held_q;

  for (genvar index = 0; index < VICTIMS; index++) begin : gen_view
    assign vic_dir_line[index]       = line_q[index];
    assign vic_dir_held_owner[index] = held_owner_q[index];
  end

  // Line order
  assign vic_haz_alloc_valid = dir_vic_alloc_valid;
  assign vic_haz_alloc_index = dir_vic_alloc.index;
  assign vic_haz_alloc_line  = dir_vic_alloc.line;

  // Events: a victim owned by a quarantined agent is a lost line. A recall that
  // ends in quarantine is counted by the snoop unit only.
  assign vic_ras_evt_valid = lost_start_q;

  always_ff @(posedge clk) begin
    if (dir_vic_alloc_valid && dir_vic_alloc.lost) begin
      vic_ras_evt       <= '0;
      vic_ras_evt.kind  <= EVT_LOST_LINE;
      vic_ras_evt.agent <= dir_vic_alloc_agent;
      vic_ras_evt.owner <= victim_owner(dir_vic_alloc.index);
      vic_ras_evt.set   <= line_set(dir_vic_alloc.line);
      vic_ras_evt.line  <= dir_vic_alloc.line;
    end
  end

  always_comb begin
    vic_ras_evt_count = '0;
    vic_ras_evt_count[EVT_LOST_LINE] = vic_ras_evt_valid;
  end

endmodule
