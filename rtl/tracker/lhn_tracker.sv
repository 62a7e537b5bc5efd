// Tracker table: one entry per tracker index, each running the flow of its
// request class once the hazard unit makes it the head of its line. Entries
// raise requests toward the directory, memory reads and writes, line sends and
// responses, and one round-robin arbiter per destination picks among them.
// Events coming back carry the owner ID and are decoded to the entry here.
module lhn_tracker
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation, line order and retire
    input  logic     ing_alloc_valid,
    input  trk_t     ing_alloc_id,
    input  req_t     ing_alloc_req,
    input  trk_vec_t haz_trk_head,
    output trk_vec_t trk_retire,

    // line blocks toward the hazard unit: trackers that retired and left their line,
    // the one that retired and passed its line to a line block, and blocks that freed
    output trk_vec_t   trk_haz_free,
    output logic       trk_haz_pass_valid,
    output block_t     trk_haz_pass_block,
    output line_t      trk_haz_pass_line,
    output block_vec_t trk_haz_block_release,

    // directory
    output logic                    trk_dir_lookup_valid,
    input  logic                    dir_trk_lookup_ready,
    output dir_lookup_t             trk_dir_lookup,
    input  logic        [BANKS-1:0] dir_trk_bank_free,
    input  set_t                    dir_trk_busy_set,
    output way_vec_t                trk_dir_busy_ways,
    input  logic                    dir_trk_result_valid,
    input  dir_result_t             dir_trk_result,

    // victim engine
    input logic        vic_trk_wake_valid,
    input set_t        vic_trk_wake_set,
    input logic        vic_trk_grant_valid,
    input trk_t        vic_trk_grant_id,
    input victim_vec_t vic_trk_busy,

    // snoop unit
    input logic      snp_trk_done_valid,
    input snp_done_t snp_trk_done,
    input logic      snp_trk_compack_valid,
    input owner_t    snp_trk_compack_owner,
    input agent_t    snp_trk_compack_agent,

    // write data
    input  logic     din_fire,
    input  din_msg_t din_msg,
    output logic     trk_lb_din_accept,

    // memory port
    output logic     trk_axi_rd_valid,
    input  logic     axi_trk_rd_ready,
    output axi_req_t trk_axi_rd,
    input  logic     axi_trk_rd_done_valid,
    input  owner_t   axi_trk_rd_done_owner,
    input  logic     axi_trk_rd_done_error,
    output logic     trk_axi_wr_valid,
    input  logic     axi_trk_wr_ready,
    output axi_req_t trk_axi_wr,
    input  logic     axi_trk_wr_taken_valid,
    input  owner_t   axi_trk_wr_taken_owner,

    // line buffers
    output logic     trk_lb_send_valid,
    input  logic     lb_trk_send_ready,
    output lb_send_t trk_lb_send,
    input  logic     lb_trk_send_done_valid,
    input  owner_t   lb_trk_send_done_owner,

    // lines given up, poisoned whole, lines whose unfilled beats are poisoned, and
    // lines written whole with the poison of each beat
    output logic [OWNERS-1:0] trk_lb_poison,
    output logic [OWNERS-1:0] trk_lb_gaps,
    output logic [OWNERS-1:0] trk_lb_whole,

    // responses
    output logic trk_egr_rsp_valid,
    input  logic egr_trk_rsp_ready,
    output rsp_t trk_egr_rsp,

    // atomic line cache
    input  trk_vec_t     haz_trk_queued,
    output logic         trk_alc_install_valid,
    input  logic         alc_trk_install_ready,
    output alc_install_t trk_alc_install,
    input  logic         alc_trk_installed_valid,
    input  trk_t         alc_trk_installed_trk,
    input  logic         alc_trk_installed_writeback,
    input  logic         alc_trk_flush_valid,
    input  trk_t         alc_trk_flush_trk,
    input  line_t        alc_trk_flush_line,
    output logic         trk_alc_flushed_valid,
    output trk_t         trk_alc_flushed_trk,
    input  logic         alc_trk_done_valid,
    input  trk_t         alc_trk_done_trk,
    input  logic         alc_trk_parked_valid,
    input  trk_t         alc_trk_parked_trk,
    input  logic         alc_trk_exec_valid,
    input  trk_t         alc_trk_exec_trk,
    input  logic         alc_trk_hold_valid,
    input  trk_t         alc_trk_hold_trk,
    output trk_vec_t     trk_alc_gather,
    output trk_vec_t     trk_alc_snoop_wait,
    output trk_vec_t     trk_alc_read_wait,
    output trk_vec_t     trk_alc_read_last,
    output trk_vec_t     trk_alc_exec_req,
    output trk_vec_t     trk_alc_line_poison,
    output trk_vec_t     trk_alc_recall_lost,

    // line reductions
    input  trk_vec_t                       haz_trk_reduce_grant,
    output trk_vec_t                       trk_haz_reduce_granted,
    output trk_vec_t                       trk_haz_reduce_ready,
    output trk_vec_t                       trk_alc_reduce_void,
    output logic                           trk_lb_clear_valid,
    output owner_t                         trk_lb_clear_line,
    input  logic [BEATS-1:0][TRACKERS-1:0] lb_trk_poison,
    output logic                           trk_ras_reduce_err_valid,
    output reduce_err_t                    trk_ras_reduce_err,

    // RAS
    input  agent_vec_t ras_trk_quarantine,
    input  logic       ras_watchdog_tick,
    output logic                        trk_ras_evt_valid,
    output evt_t                        trk_ras_evt,
    output evt_count_t                  trk_ras_evt_count,
    output lhn_ras_pkg::release_count_t trk_ras_release_count
);

  trk_request_t                  alloc_request;
  trk_outcome_t                  outcome;

  // entry outputs
  trk_request_t                  entry_request     [TRACKERS];
  trk_response_t                 entry_response    [TRACKERS];
  grant_e                        entry_send_state  [TRACKERS];
  set_t                          entry_record_set  [TRACKERS];
  way_t                          entry_record_way  [TRACKERS];
  agent_t                        entry_src         [TRACKERS];
  trk_vec_t                      entry_lookup_req;
  trk_vec_t                      entry_rd_req;
  trk_vec_t                      entry_wr_req;
  trk_vec_t                      entry_send_req;
  trk_vec_t                      entry_rsp_req;
  trk_vec_t                      entry_send_poison;
  trk_vec_t                      entry_data_wait;
  trk_vec_t                      entry_ack_wait;
  trk_vec_t                      entry_retire_ready;
  trk_vec_t                      entry_record_valid;
  trk_vec_t                      entry_install_req;
  trk_vec_t                      entry_install_poison;
  trk_vec_t                      entry_flushed;
  line_t                         entry_write_line  [TRACKERS];
  trk_vec_t                      entry_ack_alone;
  trk_vec_t                      entry_spoil;
  trk_vec_t                      entry_gaps;
  trk_vec_t                      entry_whole;
  trk_vec_t                      entry_quarantined;
  trk_vec_t                      entry_ack_release;

  // line cache events decoded per entry
  trk_vec_t                      install_grant;
  trk_vec_t                      installed_hit;
  trk_vec_t                      alc_flush_hit;
  trk_vec_t                      alc_done_hit;
  trk_vec_t                      exec_hit;
  trk_vec_t                      hold_hit;
  logic                          flushed_found;
  trk_vec_t                      flushed_onehot;

  // events decoded per entry
  trk_vec_t                      alloc_hit;
  trk_vec_t                      result_hit;
  trk_vec_t                      snoop_done_hit;
  trk_vec_t                      compack_hit;
  trk_vec_t                      compack_accept;
  trk_vec_t                      rd_done_hit;
  trk_vec_t                      wr_taken_hit;
  trk_vec_t                      send_done_hit;
  trk_vec_t                      rsp_taken;
  trk_vec_t                      din_accept;
  trk_vec_t                      data_done;
  logic                          din_write;
  // The operand flags of the header are used by the write data checks alone.
  // verilator lint_off UNUSEDSIGNAL
  din_header_t                   din_header;
  // verilator lint_on UNUSEDSIGNAL

  // grants
  trk_vec_t                      lookup_grant;
  // read by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic                          lookup_valid_q;
  // verilator lint_on UNUSEDSIGNAL
  trk_vec_t                      rd_grant;
  trk_vec_t                      wr_grant;
  trk_vec_t                      send_grant;
  trk_vec_t                      rsp_grant;
  trk_t                          rsp_out_index;
  trk_vec_t                      retire_grant;
  trk_t                          retire_index;
  logic                          retire_valid;
  line_t                         retire_line;
  agent_t                        retire_src;
  block_t                        retire_block;
  logic                          retire_way_valid;
  set_t                          retire_set;
  way_t                          retire_way;

  // retire broadcast for replay wake-up
  logic                          wake_valid_q;
  set_t                          wake_set_q;

  // line blocks
  trk_vec_t                      entry_block_want;
  trk_vec_t                      entry_block_held;
  block_t                        entry_block       [TRACKERS];
  trk_vec_t                      block_compack_hit;
  trk_vec_t                      send_take;
  trk_vec_t                      rsp_take;
  logic          [          1:0] block_offer_valid;
  block_t                        block_offer       [2];
  logic          [          1:0] block_take;
  trk_t                          block_take_trk    [2];
  logic                          retire_pass;
  logic                          owner_is_block;
  block_t                        owner_block;
  logic                          block_compack_accept;
  logic                          block_recover_allowed;
  logic                          block_recover_fire;
  block_t                        block_recover_index;
  agent_t                        block_recover_agent;
  block_vec_t                    block_busy;
  set_t                          block_busy_set    [LINE_BLOCKS];
  way_t                          block_busy_way    [LINE_BLOCKS];
  logic                          block_wake_valid_q;
  set_t                          block_wake_set_q;

  way_vec_t                      busy_ways_next;
  line_t                         result_line;

  // watchdog and quarantined writers
  trk_vec_t                      data_abort;
  trk_vec_t                      ack_abort;
  trk_t                          abort_index;
  logic                          abort_valid;
  trk_vec_t                      tracker_release;
  logic                          watchdog_evt;
  logic                          watchdog_ack;

  // line reductions
  trk_vec_t                      beat_partial;
  trk_vec_t                      beat_poison;
  trk_vec_t                      entry_lb_clear;
  trk_vec_t                      entry_err_req;
  reduce_cause_e                 entry_err_cause   [TRACKERS];
  logic          [    BEATS-1:0] entry_beats_open  [TRACKERS];
  logic          [    BEATS-1:0] entry_line_poison [TRACKERS];
  trk_vec_t                      err_grant;
  trk_t                          lb_clear_index;
  logic                          lb_clear_found;
  trk_vec_t                      lb_clear_onehot;

  // Shared buses toward the entries
  // A Sync runs the atomic flow, so the entries and the directory see it as an atomic.
  // Every Sync is answered with AtomicResult, a malformed one with a posted flag too.
  assign alloc_request = '{
          op: req_is_amo(ing_alloc_req.op) ? REQ_ATOMIC : ing_alloc_req.op,
          src: ing_alloc_req.src,
          txn: ing_alloc_req.txn,
          line: ing_alloc_req.addr[ADDR_W-1:LINE_OFFSET_W],
          amo_valid: amo_request_valid(ing_alloc_req),
          amo_posted: ing_alloc_req.op == REQ_REDUCE ||
              (ing_alloc_req.amo_posted && ing_alloc_req.op != REQ_SYNC),
          reduce: ing_alloc_req.op == REQ_REDUCE,
          size64: ing_alloc_req.amo_size64
      };

  assign outcome = '{
          replay: dir_trk_result.replay,
          replay_cause: dir_trk_result.replay_cause,
          victim: dir_trk_result.victim,
          set: dir_trk_result.set,
          way: dir_trk_result.way,
          way_valid: dir_trk_result.way_valid,
          snoop: dir_trk_result.snoop,
          snoop_op: dir_trk_result.snoop_op,
          mem_read: dir_trk_result.mem_read,
          send_data: dir_trk_result.send_data,
          grant: dir_trk_result.grant,
          stale: dir_trk_result.stale,
          lost_line: dir_trk_result.lost_line
      };

  // Event decode
  assign alloc_hit = ing_alloc_valid ? owner_tracker(OWNER_W'(ing_alloc_id)) : '0;
  assign result_hit = dir_trk_result_valid ? owner_tracker(dir_trk_result.owner) : '0;
  assign snoop_done_hit = snp_trk_done_valid ? owner_tracker(snp_trk_done.owner) : '0;
  assign compack_hit = snp_trk_compack_valid ? owner_tracker(snp_trk_compack_owner) : '0;
  assign rd_done_hit = axi_trk_rd_done_valid ? owner_tracker(axi_trk_rd_done_owner) : '0;
  assign wr_taken_hit = axi_trk_wr_taken_valid ? owner_tracker(axi_trk_wr_taken_owner) : '0;
  assign send_done_hit = lb_trk_send_done_valid ? owner_tracker(lb_trk_send_done_owner) : '0;
  // The response may carry a line block's home ID, so the entry is the issue port's.
  assign rsp_taken = (trk_egr_rsp_valid && egr_trk_rsp_ready) ? owner_tracker(
      OWNER_W'(rsp_out_index)
  ) : '0;
  assign installed_hit = alc_trk_installed_valid ? owner_tracker(
      OWNER_W'(alc_trk_installed_trk)
  ) : '0;
  assign alc_flush_hit = alc_trk_flush_valid ? owner_tracker(OWNER_W'(alc_trk_flush_trk)) : '0;
  // A parked sync request has no answer of its own, so its execution ends its part in
  // the line cache as a sent answer would.
  assign alc_done_hit = (alc_trk_done_valid ? owner_tracker(OWNER_W'(alc_trk_done_trk)) : '0) |
      (alc_trk_parked_valid ? owner_tracker(OWNER_W'(alc_trk_parked_trk)) : '0);
  assign exec_hit = alc_trk_exec_valid ? owner_tracker(OWNER_W'(alc_trk_exec_trk)) : '0;
  assign hold_hit = alc_trk_hold_valid ? owner_tracker(OWNER_W'(alc_trk_hold_trk)) : '0;

  // Write data
  lhn_tracker_din u_din (
      .clk         (clk),
      .rst_n       (rst_n),
      .din_fire    (din_fire),
      .din_msg     (din_msg),
      .quarantine  (ras_trk_quarantine),
      .request     (entry_request),
      .data_wait   (entry_data_wait),
      .beats_open  (entry_beats_open),
      .write       (din_write),
      .header      (din_header),
      .accept      (din_accept),
      .data_done   (data_done),
      .beat_partial(beat_partial),
      .beat_poison (beat_poison)
  );

  assign trk_lb_din_accept = |din_accept;

  for (genvar index = 0; index < TRACKERS; index++) begin : gen_check
    assign entry_src[index] = entry_request[index].src;
    for (genvar beat = 0; beat < BEATS; beat++) begin : gen_line_poison
      assign entry_line_poison[index][beat] = lb_trk_poison[beat][index];
    end
    // An entry that holds a line block answers only to the block's home ID.
    assign block_compack_hit[index] = snp_trk_compack_valid && owner_is_block &&
        owner_block == entry_block[index];
    assign compack_accept[index] = (entry_block_held[index] ? block_compack_hit[index] :
        compack_hit[index]) && entry_ack_wait[index] &&
        entry_request[index].src == snp_trk_compack_agent;
  end

  // Entries
  for (genvar index = 0; index < TRACKERS; index++) begin : gen_entry
    lhn_tracker_entry u_entry (
        .clk           (clk),
        .rst_n         (rst_n),
        .alloc         (alloc_hit[index]),
        .alloc_request (alloc_request),
        .head          (haz_trk_head[index]),
        .lookup_grant  (lookup_grant[index]),
        .result_valid  (result_hit[index]),
        .result        (outcome),
        .wake_valid    (wake_valid_q),
        .wake_set      (wake_set_q),
        .victim_wake_valid(vic_trk_wake_valid),
        .victim_wake_set(vic_trk_wake_set),
        .block_wake_valid(block_wake_valid_q),
        .block_wake_set(block_wake_set_q),
        .victim_grant  (vic_trk_grant_valid && (vic_trk_grant_id == trk_t'(index))),
        .victim_busy   (vic_trk_busy),
        .snoop_done    (snoop_done_hit[index]),
        .snoop_got_data(snp_trk_done.got_data),
        .snoop_fwd_done(snp_trk_done.fwd_done),
        .snoop_lost    (snp_trk_done.lost),
        .compack       (compack_accept[index]),
        .data_done     (data_done[index]),
        .data_abort    (data_abort[index]),
        .ack_abort     (ack_abort[index]),
        .quarantined   (entry_quarantined[index]),
        .rd_grant      (rd_grant[index]),
        .rd_done       (rd_done_hit[index]),
        .wr_grant      (wr_grant[index]),
        .wr_taken      (wr_taken_hit[index]),
        .send_grant    (send_grant[index]),
        .send_done     (send_done_hit[index]),
        .rsp_grant     (rsp_grant[index]),
        .rsp_taken     (rsp_taken[index]),
        .retire_grant  (retire_grant[index]),
        .block_take    (send_take[index] || rsp_take[index]),
        .block_index   (send_take[index] ? block_offer[0] : block_offer[1]),
        .queued        (haz_trk_queued[index]),
        .exec_fired    (exec_hit[index]),
        .alc_hold      (hold_hit[index]),
        .install_grant (install_grant[index]),
        .installed     (installed_hit[index]),
        .installed_writeback(alc_trk_installed_writeback),
        .alc_flush     (alc_flush_hit[index]),
        .alc_flush_line(alc_trk_flush_line),
        .alc_done      (alc_done_hit[index]),
        .install_req   (entry_install_req[index]),
        .install_poison(entry_install_poison[index]),
        .atomic_gather    (trk_alc_gather[index]),
        .atomic_snoop_wait(trk_alc_snoop_wait[index]),
        .atomic_read_wait (trk_alc_read_wait[index]),
        .atomic_read_last (trk_alc_read_last[index]),
        .atomic_exec_req  (trk_alc_exec_req[index]),
        .atomic_recall_lost(trk_alc_recall_lost[index]),
        .flushed       (entry_flushed[index]),
        .write_line    (entry_write_line[index]),
        .reduce_grant  (haz_trk_reduce_grant[index]),
        .data_accept   (din_accept[index]),
        .data_beat     (din_header.beat),
        .beat_partial  (beat_partial[index]),
        .beat_poison   (beat_poison[index]),
        .line_poison   (entry_line_poison[index]),
        .rd_error      (axi_trk_rd_done_error),
        .err_grant     (err_grant[index]),
        .reduce_granted(trk_haz_reduce_granted[index]),
        .reduce_ready  (trk_haz_reduce_ready[index]),
        .reduce_void   (trk_alc_reduce_void[index]),
        .lb_clear      (entry_lb_clear[index]),
        .data_beats_open(entry_beats_open[index]),
        .err_req       (entry_err_req[index]),
        .err_cause     (entry_err_cause[index]),
        .request       (entry_request[index]),
        .lookup_req    (entry_lookup_req[index]),
        .rd_req        (entry_rd_req[index]),
        .wr_req        (entry_wr_req[index]),
        .send_req      (entry_send_req[index]),
        .rsp_req       (entry_rsp_req[index]),
        .response      (entry_response[index]),
        .send_state    (entry_send_state[index]),
        .send_poison   (entry_send_poison[index]),
        .data_wait     (entry_data_wait[index]),
        .ack_wait      (entry_ack_wait[index]),
        .ack_alone     (entry_ack_alone[index]),
        .ack_release   (entry_ack_release[index]),
        .block_want    (entry_block_want[index]),
        .block_held    (entry_block_held[index]),
        .block         (entry_block[index]),
        .spoil         (entry_spoil[index]),
        .poison_gaps   (entry_gaps[index]),
        .write_whole   (entry_whole[index]),
        .retire_ready  (entry_retire_ready[index]),
        .record_valid  (entry_record_valid[index]),
        .record_set    (entry_record_set[index]),
        .record_way    (entry_record_way[index])
    );
  end

  assign trk_lb_poison = OWNERS'(entry_spoil);
  assign trk_lb_gaps = OWNERS'(entry_gaps);
  assign trk_lb_whole = OWNERS'(entry_whole);
  assign trk_alc_line_poison = entry_install_poison;

  // Watchdog
  lhn_tracker_watchdog u_watchdog (
      .clk          (clk),
      .rst_n        (rst_n),
      .tick         (ras_watchdog_tick),
      .quarantine   (ras_trk_quarantine),
      .src          (entry_src),
      .data_wait    (entry_data_wait),
      .ack_alone    (entry_ack_alone),
      .quarantined  (entry_quarantined),
      .data_abort   (data_abort),
      .ack_abort    (ack_abort),
      .abort_valid  (abort_valid),
      .abort_index  (abort_index),
      .overdue_abort(watchdog_evt),
      .ack_abort_any(watchdog_ack)
  );

  // Directory lookups
  lhn_tracker_lookup u_lookup (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_req          (entry_lookup_req),
      .request             (entry_request),
      .alloc_hit           (alloc_hit),
      .alloc_line          (alloc_request.line),
      .trk_dir_lookup_valid(trk_dir_lookup_valid),
      .dir_trk_lookup_ready(dir_trk_lookup_ready),
      .trk_dir_lookup      (trk_dir_lookup),
      .dir_trk_bank_free   (dir_trk_bank_free),
      .grant               (lookup_grant),
      .valid_q             (lookup_valid_q)
  );

  // Memory, line-buffer, response and install ports
  lhn_tracker_ports u_ports (
      .clk                  (clk),
      .rst_n                (rst_n),
      .request              (entry_request),
      .write_line           (entry_write_line),
      .send_state           (entry_send_state),
      .send_poison          (entry_send_poison),
      .response             (entry_response),
      .install_poison       (entry_install_poison),
      .rd_req               (entry_rd_req),
      .wr_req               (entry_wr_req),
      .send_req             (entry_send_req),
      .rsp_req              (entry_rsp_req),
      .install_req          (entry_install_req),
      .block_want           (entry_block_want),
      .rd_grant             (rd_grant),
      .wr_grant             (wr_grant),
      .send_grant           (send_grant),
      .rsp_grant            (rsp_grant),
      .install_grant        (install_grant),
      .rsp_out_index        (rsp_out_index),
      .block_offer_valid    (block_offer_valid),
      .block_offer          (block_offer),
      .send_take            (send_take),
      .rsp_take             (rsp_take),
      .block_take           (block_take),
      .block_take_trk       (block_take_trk),
      .trk_axi_rd_valid     (trk_axi_rd_valid),
      .axi_trk_rd_ready     (axi_trk_rd_ready),
      .trk_axi_rd           (trk_axi_rd),
      .trk_axi_wr_valid     (trk_axi_wr_valid),
      .axi_trk_wr_ready     (axi_trk_wr_ready),
      .trk_axi_wr           (trk_axi_wr),
      .trk_lb_send_valid    (trk_lb_send_valid),
      .lb_trk_send_ready    (lb_trk_send_ready),
      .trk_lb_send          (trk_lb_send),
      .trk_egr_rsp_valid    (trk_egr_rsp_valid),
      .egr_trk_rsp_ready    (egr_trk_rsp_ready),
      .trk_egr_rsp          (trk_egr_rsp),
      .trk_alc_install_valid(trk_alc_install_valid),
      .alc_trk_install_ready(alc_trk_install_ready),
      .trk_alc_install      (trk_alc_install)
  );

  // Line cache writebacks taken by the memory port, one a cycle at most
  lhn_ffs #(
      .N(TRACKERS)
  ) u_flushed_ffs (
      .in    (entry_flushed),
      .found (flushed_found),
      .onehot(flushed_onehot),
      .index (trk_alc_flushed_trk)
  );

  assign trk_alc_flushed_valid = flushed_found;

  // Line blocks
  assign owner_is_block = snp_trk_compack_owner >= OWNER_W'(BLOCK_BASE) &&
      int'(snp_trk_compack_owner) < BLOCK_BASE + LINE_BLOCKS;
  assign owner_block = block_t'(snp_trk_compack_owner - OWNER_W'(BLOCK_BASE));

  // An entry that retires with only its CompAck missing passes the wait to its block,
  // unless the CompAck, the watchdog or a quarantine ends the wait in this very cycle.
  // A wait that the CompAck or the watchdog ends is not counted as released.
  assign retire_pass = |(retire_grant & entry_ack_alone & entry_block_held & ~compack_accept &
                         ~ack_abort & ~entry_ack_release);
  assign tracker_release = entry_ack_release & ~compack_accept & ~ack_abort;
  assign block_recover_allowed = !abort_valid;

  lhn_tracker_block u_block (
      .clk             (clk),
      .rst_n           (rst_n),
      .offer_valid     (block_offer_valid),
      .offer_index     (block_offer),
      .take            (block_take),
      .take_trk        (block_take_trk),
      .retire_valid    (retire_valid),
      .retire_index    (retire_index),
      .retire_pass     (retire_pass),
      .retire_src      (retire_src),
      .retire_way_valid(retire_way_valid),
      .retire_set      (retire_set),
      .retire_way      (retire_way),
      .compack_valid   (snp_trk_compack_valid),
      .compack_owner   (snp_trk_compack_owner),
      .compack_agent   (snp_trk_compack_agent),
      .compack_accept  (block_compack_accept),
      .quarantine      (ras_trk_quarantine),
      .tracker_release (tracker_release),
      .release_count_q (trk_ras_release_count),
      .watchdog_tick   (ras_watchdog_tick),
      .recover_allowed (block_recover_allowed),
      .recover_fire    (block_recover_fire),
      .recover_index   (block_recover_index),
      .recover_agent   (block_recover_agent),
      .busy            (block_busy),
      .busy_set        (block_busy_set),
      .busy_way        (block_busy_way),
      .release_q       (trk_haz_block_release),
      .wake_valid_q    (block_wake_valid_q),
      .wake_set_q      (block_wake_set_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_haz_free       <= '0;
      trk_haz_pass_valid <= 1'b0;
    end else begin
      trk_haz_free       <= retire_pass ? '0 : retire_grant;
      trk_haz_pass_valid <= retire_pass;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_pass) begin
      trk_haz_pass_block <= retire_block;
      trk_haz_pass_line  <= retire_line;
    end
  end

  // Retire
  // One retire per cycle matches the one allocation per cycle of ingress, and
  // it lets every replaying entry compare against a single broadcast set.
  lhn_rr_arb #(
      .N(TRACKERS)
  ) u_retire_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (entry_retire_ready),
      .advance    (1'b1),
      .grant      (retire_grant),
      .grant_index(retire_index),
      .grant_valid(retire_valid)
  );

  // The retiring entry's fields are picked by the one-hot grant, which arrives ahead
  // of the index.
  always_comb begin
    retire_line      = '0;
    retire_src       = '0;
    retire_block     = '0;
    retire_way_valid = 1'b0;
    retire_set       = '0;
    retire_way       = '0;
    for (int index = 0; index < TRACKERS; index++) begin
      retire_line      |= retire_grant[index] ? entry_request[index].line : '0;
      retire_src       |= retire_grant[index] ? entry_request[index].src : '0;
      retire_block     |= retire_grant[index] ? entry_block[index] : '0;
      retire_way_valid |= retire_grant[index] && entry_record_valid[index];
      retire_set       |= retire_grant[index] ? entry_record_set[index] : '0;
      retire_way       |= retire_grant[index] ? entry_record_way[index] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_retire   <= '0;
      wake_valid_q <= 1'b0;
    end else begin
      trk_retire   <= retire_grant;
      wake_valid_q <= retire_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (retire_valid) begin
      wake_set_q <= line_set(retire_line);
    end
  end

  // Busy ways for the set the directory reads this cycle
  // A result arriving now is recorded only at the clock edge, so its way is
  // added here as well to leave no cycle in which it looks free.
  always_comb begin
    busy_ways_next = '0;
    for (int index = 0; index < TRACKERS; index++) begin
      if (entry_record_valid[index] && entry_record_set[index] == dir_trk_busy_set) begin
        busy_ways_next[entry_record_way[index]] = 1'b1;
      end
    end
    if (dir_trk_result_valid && !dir_trk_result.replay && dir_trk_result.way_valid &&
        dir_trk_result.set == dir_trk_busy_set) begin
      busy_ways_next[dir_trk_result.way] = 1'b1;
    end
    // ways kept by line blocks for the trackers that passed them their CompAck wait
    for (int entry = 0; entry < LINE_BLOCKS; entry++) begin
      if (block_busy[entry] && block_busy_set[entry] == dir_trk_busy_set) begin
        busy_ways_next[block_busy_way[entry]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_dir_busy_ways <= '0;
    end else begin
      trk_dir_busy_ways <= busy_ways_next;
    end
  end

  // Operand buffer clear, in the cycle the DBID wins the response port
  lhn_ffs #(
      .N(TRACKERS)
  ) u_lb_clear_ffs (
      .in    (entry_lb_clear),
      .found (lb_clear_found),
      .onehot(lb_clear_onehot),
      .index (lb_clear_index)
  );

  assign trk_lb_clear_valid = lb_clear_found;
  assign trk_lb_clear_line  = OWNER_W'(lb_clear_index);

  // Error events and reduction errors
  always_comb begin
    result_line = '0;
    for (int index = 0; index < TRACKERS; index++) begin
      if (result_hit[index]) begin
        result_line = entry_request[index].line;
      end
    end
  end

  lhn_tracker_events u_events (
      .clk                (clk),
      .rst_n              (rst_n),
      .lost_valid         (dir_trk_result_valid && !dir_trk_result.replay &&
                           dir_trk_result.lost_line),
      .lost_agent         (dir_trk_result.owner_agent),
      .lost_owner         (dir_trk_result.owner),
      .lost_set           (dir_trk_result.set),
      .lost_way           (dir_trk_result.way),
      .lost_line          (result_line),
      .din_write          (din_write),
      .din_parity_ok      (din_header.parity_ok),
      .din_quarantined    (din_header.quarantined),
      .din_accepted       (trk_lb_din_accept),
      .din_kind           (din_header.kind),
      .din_src            (din_header.src),
      .din_owner          (din_header.owner),
      .din_attempt        (din_header.attempt),
      .compack_valid      (snp_trk_compack_valid),
      .compack_taken      ((|compack_accept) || block_compack_accept),
      .compack_owner      (snp_trk_compack_owner),
      .compack_agent      (snp_trk_compack_agent),
      .watchdog_valid     (watchdog_evt),
      .watchdog_agent     (entry_request[abort_index].src),
      .watchdog_trk       (abort_index),
      .watchdog_ack       (watchdog_ack),
      .block_recover_valid(block_recover_fire),
      .block_recover_agent(block_recover_agent),
      .block_recover_index(block_recover_index),
      .evt_valid          (trk_ras_evt_valid),
      .evt                (trk_ras_evt),
      .evt_count          (trk_ras_evt_count),
      .err_req            (entry_err_req),
      .err_cause          (entry_err_cause),
      .err_request        (entry_request),
      .err_grant          (err_grant),
      .reduce_err_valid   (trk_ras_reduce_err_valid),
      .reduce_err         (trk_ras_reduce_err)
  );

  // The result fields below are informational, and an unfinished forward is handled the
  // same way whether or not the owner reported no copy.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;
  assign unused_inputs = ^{dir_trk_result.state_before,
                           dir_trk_result.requester_present,
                           ing_alloc_req.amo_op, ing_alloc_req.amo_posted,
                           ing_alloc_req.amo_operand, ing_alloc_req.credit_used,
                           ing_alloc_req.addr[LINE_OFFSET_W-1:0], snp_trk_done.no_copy,
                           snp_trk_done.lost, flushed_onehot, lb_clear_onehot};
  // verilator lint_on UNUSEDSIGNAL

endmodule
