// Tracker table: one entry per tracker index, each running the flow of its
// request class once the hazard unit makes it the head of its line. Entries
// raise requests toward the directory, memory reads and writes, line sends and
// responses, and one round-robin arbiter per destination picks among them.
// Events coming back carry the owner ID and are decoded to the entry here.
// Line reductions check their operand beats here, and their errors leave one a cycle.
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

  localparam int AXI_REQ_W = $bits(axi_req_t);
  localparam int SEND_W = $bits(lb_send_t);
  localparam int RSP_W = $bits(rsp_t);
  localparam int INSTALL_W = $bits(alc_install_t);
  // A lookup taken at D0 writes its bank at D4, so the lookup we load now meets
  // the one taken three cycles ago.
  localparam int LOOKUP_AHEAD = 3;

  typedef struct packed {
    din_kind_e kind;
    agent_t    src;
    owner_t    owner;
    attempt_t  attempt;
    logic      beat;
    logic      parity_ok;
    logic      quarantined;
    logic      poison;
    logic      payload_ok;
    logic      whole_words;
    logic      whole_doubles;
  } din_header_t;

  trk_request_t                                    alloc_request;
  trk_outcome_t                                    outcome;

  // entry outputs
  trk_request_t                                    entry_request          [    TRACKERS];
  trk_response_t                                   entry_response         [    TRACKERS];
  grant_e                                          entry_send_state       [    TRACKERS];
  set_t                                            entry_record_set       [    TRACKERS];
  way_t                                            entry_record_way       [    TRACKERS];
  trk_vec_t                                        entry_lookup_req;
  trk_vec_t                                        entry_rd_req;
  trk_vec_t                                        entry_wr_req;
  trk_vec_t                                        entry_send_req;
  trk_vec_t                                        entry_rsp_req;
  trk_vec_t                                        entry_send_poison;
  trk_vec_t                                        entry_data_wait;
  trk_vec_t                                        entry_ack_wait;
  trk_vec_t                                        entry_retire_ready;
  trk_vec_t                                        entry_record_valid;
  trk_vec_t                                        entry_install_req;
  trk_vec_t                                        entry_install_poison;
  trk_vec_t                                        entry_flushed;
  line_t                                           entry_write_line       [    TRACKERS];

  // line cache events decoded per entry
  trk_vec_t                                        install_grant;
  trk_vec_t                                        installed_hit;
  trk_vec_t                                        alc_flush_hit;
  trk_vec_t                                        alc_done_hit;
  trk_vec_t                                        exec_hit;
  trk_vec_t                                        hold_hit;
  logic          [    TRACKERS-1:0][INSTALL_W-1:0] install_payload;
  logic          [   INSTALL_W-1:0]                install_out;
  logic                                            flushed_found;
  trk_vec_t                                        flushed_onehot;

  // events decoded per entry
  trk_vec_t                                        alloc_hit;
  trk_vec_t                                        result_hit;
  trk_vec_t                                        snoop_done_hit;
  trk_vec_t                                        compack_hit;
  trk_vec_t                                        compack_accept;
  trk_vec_t                                        rd_done_hit;
  trk_vec_t                                        wr_taken_hit;
  trk_vec_t                                        send_done_hit;
  trk_vec_t                                        rsp_taken;
  trk_vec_t                                        din_owner_hit;
  trk_vec_t                                        din_accept;
  trk_vec_t                                        data_done;

  // grants
  trk_vec_t                                        lookup_candidate;
  trk_vec_t                                        lookup_arb_grant;
  logic                                            lookup_arb_valid;
  trk_t                                            lookup_arb_index;
  logic                                            lookup_advance;
  dir_lookup_t                                     lookup_payload         [    TRACKERS];
  dir_lookup_t                                     lookup_selected;
  logic                                            lookup_valid_q;
  dir_lookup_t                                     lookup_q;
  trk_vec_t                                        lookup_held_q;
  logic                                            lookup_taken;
  logic                                            lookup_load;
  logic          [LOOKUP_AHEAD-2:0]                taken_valid_q;
  set_t                                            taken_set_q            [LOOKUP_AHEAD-1];
  logic                                            oldest_superseded;
  logic          [       BANKS-1:0]                bank_soon_busy_next;
  trk_vec_t                                        entry_bank_busy_q;
  trk_vec_t                                        lookup_grant;
  trk_vec_t                                        rd_grant;
  trk_vec_t                                        wr_grant;
  trk_vec_t                                        send_grant;
  trk_vec_t                                        rsp_grant;
  trk_vec_t                                        retire_grant;
  trk_t                                            retire_index;
  logic                                            retire_valid;

  logic          [    TRACKERS-1:0][AXI_REQ_W-1:0] rd_payload;
  logic          [    TRACKERS-1:0][AXI_REQ_W-1:0] wr_payload;
  logic          [    TRACKERS-1:0][   SEND_W-1:0] send_payload;
  logic          [    TRACKERS-1:0][    RSP_W-1:0] rsp_payload;
  logic          [   AXI_REQ_W-1:0]                rd_out;
  logic          [   AXI_REQ_W-1:0]                wr_out;
  logic          [      SEND_W-1:0]                send_out;
  logic          [       RSP_W-1:0]                rsp_out;

  // retire broadcast for replay wake-up
  logic                                            wake_valid_q;
  set_t                                            wake_set_q;

  // indices of the issue ports that no one needs
  trk_t                                            rd_grant_index;
  trk_t                                            rd_out_index;
  trk_t                                            wr_grant_index;
  trk_t                                            wr_out_index;
  trk_t                                            install_grant_index;
  trk_t                                            install_out_index;

  // line blocks
  trk_vec_t                                        entry_block_want;
  trk_vec_t                                        entry_block_held;
  block_t                                          entry_block            [    TRACKERS];
  trk_vec_t                                        block_compack_hit;
  trk_vec_t                                        send_take;
  trk_vec_t                                        rsp_take;
  logic          [                 1:0]            block_offer_valid;
  block_t                                          block_offer            [           2];
  logic          [                 1:0]            block_take;
  trk_t                                            block_take_trk         [           2];
  trk_t                                            send_grant_index;
  trk_t                                            rsp_grant_index;
  trk_t                                            send_out_index;
  trk_t                                            rsp_out_index;
  logic                                            send_block_valid_q;
  block_t                                          send_block_q;
  logic                                            rsp_block_valid_q;
  block_t                                          rsp_block_q;
  logic                                            retire_pass;
  logic                                            owner_is_block;
  block_t                                          owner_block;
  logic                                            block_compack_accept;
  logic                                            block_recover_allowed;
  logic                                            block_recover_fire;
  block_t                                          block_recover_index;
  agent_t                                          block_recover_agent;
  block_vec_t                                      block_busy;
  set_t                                            block_busy_set         [ LINE_BLOCKS];
  way_t                                            block_busy_way         [ LINE_BLOCKS];
  logic                                            block_wake_valid_q;
  set_t                                            block_wake_set_q;

  logic                                            din_valid_q;
  din_header_t                                     din_q;
  logic                                            din_write;

  way_vec_t                                        busy_ways_next;

  line_t                                           result_line;

  // watchdog and quarantined writers
  localparam int AGE_W = 2;
  localparam logic [AGE_W-1:0] AGE_OVERDUE = 2'd2;

  logic       [AGE_W-1:0] age_q                [TRACKERS];
  trk_vec_t               entry_ack_alone;
  trk_vec_t               entry_spoil;
  trk_vec_t               entry_gaps;
  trk_vec_t               entry_whole;
  trk_vec_t               writer_quarantined_q;
  trk_vec_t               overdue;
  trk_vec_t               abort_request;
  trk_vec_t               abort_grant;
  trk_t                   abort_index;
  logic                   abort_valid;
  trk_vec_t               data_abort;
  trk_vec_t               ack_abort;
  trk_vec_t               entry_quarantined;
  trk_vec_t               entry_ack_release;
  trk_vec_t               tracker_release;
  logic                   watchdog_evt;
  logic                   watchdog_ack;

  // line reductions
  trk_vec_t                                        beat_partial;
  trk_vec_t                                        beat_poison;
  trk_vec_t                                        entry_lb_clear;
  trk_vec_t                                        entry_err_req;
  reduce_cause_e                                   entry_err_cause        [    TRACKERS];
  logic          [       BEATS-1:0]                entry_beats_open       [    TRACKERS];
  logic          [       BEATS-1:0]                entry_line_poison      [    TRACKERS];
  trk_vec_t                                        err_grant;
  trk_t                                            lb_clear_index;
  logic                                            lb_clear_found;
  trk_vec_t                                        lb_clear_onehot;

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

  // Write data header, checked one cycle after the beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      din_valid_q <= 1'b0;
    end else begin
      din_valid_q <= din_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (din_fire) begin
      din_q.kind      <= din_msg.din.kind;
      din_q.src       <= din_msg.din.src;
      din_q.owner     <= din_msg.din.owner;
      din_q.beat      <= din_msg.din.beat;
      din_q.parity_ok <= din_msg.header_parity == din_header_parity(din_msg.din);
    end
  end

  // Beats of quarantined agents are dropped and counted.
  always_ff @(posedge clk) begin
    if (din_fire) begin
      din_q.attempt     <= din_msg.din.attempt;
      din_q.quarantined <= agent_in(ras_trk_quarantine, din_msg.din.src);
    end
  end

  // Reduction operand checks, taken at the port so that only flags are kept. A beat
  // with bad payload parity is poisoned by the line buffer, so it counts as poisoned
  // here too, whatever its mask says.
  logic [BEAT_BYTES/4-1:0] word_whole;
  logic [BEAT_BYTES/8-1:0] double_whole;

  for (genvar word = 0; word < BEAT_BYTES / 4; word++) begin : gen_word_mask
    assign word_whole[word] = din_msg.din.mask[4*word+:4] inside {4'h0, 4'hf};
  end

  for (genvar double = 0; double < BEAT_BYTES / 8; double++) begin : gen_double_mask
    assign double_whole[double] = din_msg.din.mask[8*double+:8] inside {8'h00, 8'hff};
  end

  always_ff @(posedge clk) begin
    if (din_fire) begin
      din_q.poison        <= din_msg.din.poison;
      din_q.payload_ok    <= din_msg.payload_parity == din_payload_parity(din_msg.din);
      din_q.whole_words   <= &word_whole;
      din_q.whole_doubles <= &double_whole;
    end
  end

  assign din_write     = din_valid_q && din_q.kind == DIN_WRITE;
  assign din_owner_hit = owner_tracker(din_q.owner);

  for (genvar index = 0; index < TRACKERS; index++) begin : gen_check
    assign din_accept[index] = din_write && din_q.parity_ok && !din_q.quarantined &&
        din_owner_hit[index] &&
        entry_data_wait[index] && entry_request[index].src == din_q.src &&
        entry_beats_open[index][din_q.beat];
    assign data_done[index] = din_accept[index] && din_q.beat;
    assign beat_partial[index] = din_q.payload_ok &&
        !(entry_request[index].size64 ? din_q.whole_doubles : din_q.whole_words);
    assign beat_poison[index] = din_q.poison || !din_q.payload_ok;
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

  assign trk_lb_din_accept = |din_accept;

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
        .data_beat     (din_q.beat),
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

    // Bank hint, registered per entry from the mask's next value and the line the
    // entry will hold, so the shared mask stays off the arbiter's inputs
    line_t entry_line_next;

    assign entry_line_next = alloc_hit[index] ? alloc_request.line : entry_request[index].line;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_bank_busy_q[index] <= 1'b0;
      end else begin
        entry_bank_busy_q[index] <= bank_soon_busy_next[set_bank(line_set(entry_line_next))];
      end
    end

    assign lookup_candidate[index] = entry_lookup_req[index] && !lookup_held_q[index] &&
        !entry_bank_busy_q[index];

    assign lookup_payload[index] = dir_lookup_t'{
            owner: OWNER_W'(index),
            op: entry_request[index].op,
            src: entry_request[index].src,
            txn: entry_request[index].txn,
            line: entry_request[index].line
        };
    assign rd_payload[index] = axi_req_t'{
            owner: OWNER_W'(index),
            line: entry_request[index].line
        };
    assign wr_payload[index] = axi_req_t'{
            owner: OWNER_W'(index),
            line: entry_write_line[index]
        };
    assign install_payload[index] = alc_install_t'{
            trk: TRK_W'(index),
            line: entry_request[index].line,
            poison: entry_install_poison[index] && !entry_request[index].reduce,
            reduce: entry_request[index].reduce
        };
    assign send_payload[index] = lb_send_t'{
            line_index: OWNER_W'(index),
            dest: entry_request[index].src,
            txn: entry_request[index].txn,
            home_id: OWNER_W'(index),
            grant: entry_send_state[index],
            poison: entry_send_poison[index]
        };
    assign rsp_payload[index] = rsp_t'{
            op: entry_response[index].op,
            dest: entry_request[index].src,
            txn: entry_request[index].txn,
            home_id: OWNER_W'(index),
            status: entry_response[index].status,
            credit_class: CLASS_READ,
            grant: entry_response[index].grant,
            result: '0
        };
  end

  assign trk_lb_poison = OWNERS'(entry_spoil);
  assign trk_lb_gaps = OWNERS'(entry_gaps);
  assign trk_lb_whole = OWNERS'(entry_whole);
  assign trk_alc_line_poison = entry_install_poison;

  // Watchdog
  // Each entry that waits for write data or only for its CompAck ages by one at
  // every watchdog period, and at two periods it is overdue. A writer found in the
  // quarantine mask is given up at once. One entry is acted on per cycle.
  for (genvar index = 0; index < TRACKERS; index++) begin : gen_watchdog
    logic watched;

    assign watched = entry_data_wait[index] || entry_ack_alone[index];
    assign entry_quarantined[index] = agent_in(ras_trk_quarantine, entry_request[index].src);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_q[index] <= '0;
      end else if (!watched || abort_grant[index]) begin
        age_q[index] <= '0;
      end else if (ras_watchdog_tick && age_q[index] != AGE_OVERDUE) begin
        age_q[index] <= age_q[index] + AGE_W'(1);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writer_quarantined_q[index] <= 1'b0;
      end else begin
        writer_quarantined_q[index] <= entry_data_wait[index] && entry_quarantined[index];
      end
    end

    assign overdue[index] = watched && age_q[index] == AGE_OVERDUE;
    assign abort_request[index] = overdue[index] ||
        (writer_quarantined_q[index] && entry_data_wait[index]);
  end

  lhn_rr_arb #(
      .N(TRACKERS)
  ) u_abort_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (abort_request),
      .advance    (abort_valid),
      .grant      (abort_grant),
      .grant_index(abort_index),
      .grant_valid(abort_valid)
  );

  assign data_abort   = abort_grant & entry_data_wait;
  assign ack_abort    = abort_grant & entry_ack_alone;
  assign watchdog_evt = |(abort_grant & overdue);
  assign watchdog_ack = |(abort_grant & entry_ack_alone);

  // Directory lookups
  // The lookup is offered from a register so that the arbiter and its 64-to-1
  // mux stay off the directory's D0 path. The register holds its lookup until
  // the directory takes it and is offered only while its bank is free. A bank
  // is busy only for the D4 writes of lookups we already handed over, so a
  // held lookup waits at most four cycles.
  // The arbiter's priority moves only when the register loads, so a pick that
  // waits for a full register keeps its turn.
  assign lookup_advance = !lookup_valid_q || lookup_taken;

  lhn_rr_arb #(
      .N(TRACKERS)
  ) u_lookup_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (lookup_candidate),
      .advance    (lookup_advance),
      .grant      (lookup_arb_grant),
      .grant_index(lookup_arb_index),
      .grant_valid(lookup_arb_valid)
  );

  // Payload mux
  always_comb begin
    lookup_selected = '0;
    for (int index = 0; index < TRACKERS; index++) begin
      lookup_selected |= lookup_arb_grant[index] ? lookup_payload[index] : '0;
    end
  end

  assign trk_dir_lookup_valid = lookup_valid_q && dir_trk_bank_free[set_bank(
      line_set(lookup_q.line)
  )];
  assign trk_dir_lookup = lookup_q;
  assign lookup_taken = trk_dir_lookup_valid && dir_trk_lookup_ready;
  assign lookup_load = lookup_arb_valid && lookup_advance;
  assign lookup_grant = lookup_taken ? lookup_held_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
      lookup_held_q  <= '0;
    end else if (lookup_load || lookup_taken) begin
      lookup_valid_q <= lookup_load;
      lookup_held_q  <= lookup_load ? lookup_arb_grant : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_load) begin
      lookup_q <= lookup_selected;
    end
  end

  // Banks written next cycle by our own earlier lookups
  // Entries of that bank sit out one round, so the register rarely loads a
  // lookup that will find its bank busy. A later lookup of the same set
  // supersedes the write, which keeps same-set bursts at one per cycle. The
  // directory's own bank_free still decides the offer.
  // The mask is registered in each entry, so it is built a cycle ahead from the
  // lookups taken two cycles ago, in the last cycle and in this one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_valid_q <= '0;
    end else begin
      taken_valid_q <= {taken_valid_q[LOOKUP_AHEAD-3:0], lookup_taken};
    end
  end

  always_ff @(posedge clk) begin
    taken_set_q[0] <= line_set(lookup_q.line);
    for (int stage = 1; stage < LOOKUP_AHEAD - 1; stage++) begin
      taken_set_q[stage] <= taken_set_q[stage-1];
    end
  end

  always_comb begin
    oldest_superseded = lookup_taken && line_set(lookup_q.line) == taken_set_q[LOOKUP_AHEAD-2];
    for (int stage = 0; stage < LOOKUP_AHEAD - 2; stage++) begin
      oldest_superseded |= taken_valid_q[stage] &&
          taken_set_q[stage] == taken_set_q[LOOKUP_AHEAD-2];
    end
  end

  always_comb begin
    bank_soon_busy_next = '0;
    if (taken_valid_q[LOOKUP_AHEAD-2] && !oldest_superseded) begin
      bank_soon_busy_next[set_bank(taken_set_q[LOOKUP_AHEAD-2])] = 1'b1;
    end
  end

  // Memory, line-buffer and response ports
  lhn_tracker_issue #(
      .N    (TRACKERS),
      .WIDTH(AXI_REQ_W)
  ) u_rd_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (entry_rd_req),
      .payload    (rd_payload),
      .grant      (rd_grant),
      .grant_index(rd_grant_index),
      .out_index  (rd_out_index),
      .out_valid  (trk_axi_rd_valid),
      .out_ready  (axi_trk_rd_ready),
      .out_payload(rd_out)
  );

  lhn_tracker_issue #(
      .N    (TRACKERS),
      .WIDTH(AXI_REQ_W)
  ) u_wr_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (entry_wr_req),
      .payload    (wr_payload),
      .grant      (wr_grant),
      .grant_index(wr_grant_index),
      .out_index  (wr_out_index),
      .out_valid  (trk_axi_wr_valid),
      .out_ready  (axi_trk_wr_ready),
      .out_payload(wr_out)
  );

  lhn_tracker_issue #(
      .N    (TRACKERS),
      .WIDTH(SEND_W)
  ) u_send_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (entry_send_req),
      .payload    (send_payload),
      .grant      (send_grant),
      .grant_index(send_grant_index),
      .out_index  (send_out_index),
      .out_valid  (trk_lb_send_valid),
      .out_ready  (lb_trk_send_ready),
      .out_payload(send_out)
  );

  lhn_tracker_issue #(
      .N    (TRACKERS),
      .WIDTH(RSP_W)
  ) u_rsp_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (entry_rsp_req),
      .payload    (rsp_payload),
      .grant      (rsp_grant),
      .grant_index(rsp_grant_index),
      .out_index  (rsp_out_index),
      .out_valid  (trk_egr_rsp_valid),
      .out_ready  (egr_trk_rsp_ready),
      .out_payload(rsp_out)
  );

  lhn_tracker_issue #(
      .N    (TRACKERS),
      .WIDTH(INSTALL_W)
  ) u_install_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (entry_install_req),
      .payload    (install_payload),
      .grant      (install_grant),
      .grant_index(install_grant_index),
      .out_index  (install_out_index),
      .out_valid  (trk_alc_install_valid),
      .out_ready  (alc_trk_install_ready),
      .out_payload(install_out)
  );

  assign trk_alc_install = alc_install_t'(install_out);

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

  assign trk_axi_rd  = axi_req_t'(rd_out);
  assign trk_axi_wr  = axi_req_t'(wr_out);
  // A message that took a line block carries the block's home ID.
  always_comb begin
    trk_lb_send = lb_send_t'(send_out);
    if (send_block_valid_q) begin
      trk_lb_send.home_id = OWNER_W'(BLOCK_BASE) + OWNER_W'(send_block_q);
    end
    trk_egr_rsp = rsp_t'(rsp_out);
    if (rsp_block_valid_q) begin
      trk_egr_rsp.home_id = OWNER_W'(BLOCK_BASE) + OWNER_W'(rsp_block_q);
    end
  end

  // Line blocks
  // The send port takes offer 0 and the response port offer 1, for an entry whose
  // message needs a CompAck that a block may wait for. The block's home ID rides with
  // the message in the port's output register.
  assign send_take = (block_offer_valid[0] ? send_grant : '0) & entry_block_want;
  assign rsp_take = (block_offer_valid[1] ? rsp_grant : '0) & entry_block_want;
  assign block_take = {|rsp_take, |send_take};
  assign block_take_trk[0] = send_grant_index;
  assign block_take_trk[1] = rsp_grant_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_block_valid_q <= 1'b0;
      rsp_block_valid_q  <= 1'b0;
    end else begin
      if (|send_grant) send_block_valid_q <= block_take[0];
      if (|rsp_grant) rsp_block_valid_q <= block_take[1];
    end
  end

  always_ff @(posedge clk) begin
    if (block_take[0]) send_block_q <= block_offer[0];
    if (block_take[1]) rsp_block_q <= block_offer[1];
  end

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
      .retire_src      (entry_request[retire_index].src),
      .retire_way_valid(entry_record_valid[retire_index]),
      .retire_set      (entry_record_set[retire_index]),
      .retire_way      (entry_record_way[retire_index]),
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
      trk_haz_pass_block <= entry_block[retire_index];
      trk_haz_pass_line  <= entry_request[retire_index].line;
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
      wake_set_q <= line_set(entry_request[retire_index].line);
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
      .din_parity_ok      (din_q.parity_ok),
      .din_quarantined    (din_q.quarantined),
      .din_accepted       (trk_lb_din_accept),
      .din_kind           (din_q.kind),
      .din_src            (din_q.src),
      .din_owner          (din_q.owner),
      .din_attempt        (din_q.attempt),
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
                           snp_trk_done.lost, flushed_onehot, rd_grant_index, rd_out_index,
                           wr_grant_index, wr_out_index, install_grant_index, lookup_arb_index,
                           install_out_index, send_out_index, lb_clear_onehot};
  // verilator lint_on UNUSEDSIGNAL

endmodule
