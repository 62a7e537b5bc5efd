// Tracker table rules seen at its ports. A shadow per tracker index follows one
// allocation from ing_alloc to trk_retire and records what went out and what
// came back, so a retire can be checked against everything it owes.

// Whole port structs come in, and only some fields are checked
// verilator lint_off UNUSEDSIGNAL
module lhn_tracker_chk
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     ing_alloc_valid,
    input trk_t     ing_alloc_id,
    input req_t     ing_alloc_req,
    input trk_vec_t trk_retire,

    input logic                    trk_dir_lookup_valid,
    input logic                    dir_trk_lookup_ready,
    input dir_lookup_t             trk_dir_lookup,
    input logic        [BANKS-1:0] dir_trk_bank_free,
    input logic                    dir_trk_result_valid,
    input dir_result_t             dir_trk_result,

    input logic      snp_trk_done_valid,
    input snp_done_t snp_trk_done,
    input logic      snp_trk_compack_valid,
    input owner_t    snp_trk_compack_owner,
    input agent_t    snp_trk_compack_agent,

    input logic     trk_axi_rd_valid,
    input logic     axi_trk_rd_ready,
    input axi_req_t trk_axi_rd,
    input logic     axi_trk_rd_done_valid,
    input owner_t   axi_trk_rd_done_owner,
    input logic     trk_axi_wr_valid,
    input logic     axi_trk_wr_ready,
    input axi_req_t trk_axi_wr,
    input logic     axi_trk_wr_taken_valid,
    input owner_t   axi_trk_wr_taken_owner,

    input logic     trk_lb_send_valid,
    input logic     lb_trk_send_ready,
    input lb_send_t trk_lb_send,
    input logic     lb_trk_send_done_valid,
    input owner_t   lb_trk_send_done_owner,

    input logic trk_egr_rsp_valid,
    input logic egr_trk_rsp_ready,
    input rsp_t trk_egr_rsp,
    input logic alc_trk_done_valid,
    input trk_t alc_trk_done_trk,
    input logic alc_trk_parked_valid,
    input trk_t alc_trk_parked_trk,
    input logic alc_trk_installed_valid,
    input trk_t alc_trk_installed_trk,
    input logic alc_trk_installed_writeback,

    // install requests toward the line cache
    input logic         trk_alc_install_valid,
    input alc_install_t trk_alc_install,

    input logic lookup_valid_q,

    // the tracker of the response in the output register, and retires that leave their
    // line (the others pass their CompAck wait to a line block)
    input trk_t     rsp_out_index,
    input trk_vec_t trk_haz_free,

    // a CompAck wait also ends by the watchdog or by a quarantine of the requester
    input trk_vec_t   ack_abort,
    input agent_vec_t ras_trk_quarantine
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  logic lookup_fire;
  logic rd_fire;
  logic wr_fire;
  logic send_fire;
  logic rsp_fire;

  assign lookup_fire = trk_dir_lookup_valid && dir_trk_lookup_ready;
  assign rd_fire     = trk_axi_rd_valid && axi_trk_rd_ready;
  assign wr_fire     = trk_axi_wr_valid && axi_trk_wr_ready;
  assign send_fire   = trk_lb_send_valid && lb_trk_send_ready;
  assign rsp_fire    = trk_egr_rsp_valid && egr_trk_rsp_ready;

  // Port handshakes
  lhn_handshake_chk #(
      .WIDTH($bits(axi_req_t))
  ) rd_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(trk_axi_rd_valid),
      .ready(axi_trk_rd_ready),
      .data (trk_axi_rd)
  );

  lhn_handshake_chk #(
      .WIDTH($bits(axi_req_t))
  ) wr_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(trk_axi_wr_valid),
      .ready(axi_trk_wr_ready),
      .data (trk_axi_wr)
  );

  lhn_handshake_chk #(
      .WIDTH($bits(lb_send_t))
  ) send_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(trk_lb_send_valid),
      .ready(lb_trk_send_ready),
      .data (trk_lb_send)
  );

  lhn_handshake_chk #(
      .WIDTH($bits(rsp_t))
  ) rsp_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(trk_egr_rsp_valid),
      .ready(egr_trk_rsp_ready),
      .data (trk_egr_rsp)
  );

  lookup_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_dir_lookup_valid |-> dir_trk_bank_free[set_bank(
      line_set(trk_dir_lookup.line)
  )])
  else $error("tracker: lookup offered to a bank that is not free");

  // A held lookup is blocked only by the D4 writes of the four lookups handed
  // over before it. Cycles before the directory is initialised do not count.
  localparam int LOOKUP_BLOCK_BOUND = 4;

  int lookup_blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_blocked_q <= 0;
    end else if (lookup_valid_q && !trk_dir_lookup_valid && |dir_trk_bank_free) begin
      lookup_blocked_q <= lookup_blocked_q + 1;
    end else if (!lookup_valid_q || trk_dir_lookup_valid) begin
      lookup_blocked_q <= 0;
    end
  end

  lookup_block_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_blocked_q <= LOOKUP_BLOCK_BOUND)
  else $error("tracker: held lookup blocked for %0d cycles", lookup_blocked_q);

  lookup_from_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_dir_lookup_valid |-> int'(trk_dir_lookup.owner) < TRACKERS)
  else $error("tracker: lookup owner %0d is not a tracker", trk_dir_lookup.owner);

  // Shadow per tracker
  for (genvar index = 0; index < TRACKERS; index++) begin : gen_tracker
    localparam owner_t OWNER = OWNER_W'(index);

    logic    alloc_here;
    logic    result_here;
    logic    done_here;
    logic    compack_here;
    logic    completion_here;

    logic    allocated_q;
    req_op_e op_q;
    agent_t  src_q;
    logic    lookup_open_q;
    logic    snoop_open_q;
    logic    rd_open_q;
    logic    wr_open_q;
    logic    send_open_q;
    logic    completed_q;
    logic    compack_q;
    logic    ack_excused_q;
    logic    write_owed_q;
    logic    write_taken_q;
    logic    sent_q;
    owner_t  sent_home_q;
    logic    rsp_here;
    logic    recall_q;
    logic    recall_lost_q;

    assign alloc_here = ing_alloc_valid && ing_alloc_id == TRK_W'(index);
    assign result_here = dir_trk_result_valid && dir_trk_result.owner == OWNER;
    assign done_here = snp_trk_done_valid && snp_trk_done.owner == OWNER;
    // The CompAck comes back with the home ID that the data or Comp carried.
    assign compack_here = snp_trk_compack_valid && snp_trk_compack_agent == src_q &&
        snp_trk_compack_owner == (sent_q ? sent_home_q : OWNER);
    assign rsp_here = rsp_fire && rsp_out_index == TRK_W'(index);

    // Recalled dirty data of an atomic goes to the line cache, and the line cache
    // hands the tracker a line to write when it evicts or does not install.
    // Completion is a Comp, CompDBID or AtomicResult, the last data beat read out for
    // the requester, an owner's answer that it forwarded the line itself, the
    // requester's CompAck for a line that the owner forwarded while its answer was
    // lost, the atomic line cache's answer, or a sync request parking, whose answer the
    // sync unit sends later.
    assign completion_here = (rsp_here &&
                              trk_egr_rsp.op inside {RSP_COMP, RSP_COMP_DBID, RSP_AMO_RESULT}) ||
        (alc_trk_done_valid && alc_trk_done_trk == TRK_W'(index)) ||
        (alc_trk_parked_valid && alc_trk_parked_trk == TRK_W'(index)) ||
        (lb_trk_send_done_valid && lb_trk_send_done_owner == OWNER) ||
        (done_here && snp_trk_done.fwd_done) || (compack_here && !sent_q);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        allocated_q <= 1'b0;
      end else if (alloc_here || trk_retire[index]) begin
        allocated_q <= alloc_here;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_here) begin
        op_q  <= ing_alloc_req.op;
        src_q <= ing_alloc_req.src;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lookup_open_q <= 1'b0;
        snoop_open_q  <= 1'b0;
        rd_open_q     <= 1'b0;
        wr_open_q     <= 1'b0;
        send_open_q   <= 1'b0;
        completed_q   <= 1'b0;
        compack_q     <= 1'b0;
        ack_excused_q <= 1'b0;
        write_owed_q  <= 1'b0;
        write_taken_q <= 1'b0;
        sent_q        <= 1'b0;
      end else if (alloc_here) begin
        sent_q        <= 1'b0;
        lookup_open_q <= 1'b0;
        snoop_open_q  <= 1'b0;
        rd_open_q     <= 1'b0;
        wr_open_q     <= 1'b0;
        send_open_q   <= 1'b0;
        completed_q   <= 1'b0;
        compack_q     <= 1'b0;
        ack_excused_q <= 1'b0;
        write_owed_q  <= 1'b0;
        write_taken_q <= 1'b0;
      end else begin
        if (lookup_fire && trk_dir_lookup.owner == OWNER) lookup_open_q <= 1'b1;
        else if (result_here) lookup_open_q <= 1'b0;

        if (result_here && !dir_trk_result.replay && dir_trk_result.snoop) snoop_open_q <= 1'b1;
        else if (done_here) snoop_open_q <= 1'b0;

        if (rd_fire && trk_axi_rd.owner == OWNER) rd_open_q <= 1'b1;
        else if (axi_trk_rd_done_valid && axi_trk_rd_done_owner == OWNER) rd_open_q <= 1'b0;

        if (wr_fire && trk_axi_wr.owner == OWNER) wr_open_q <= 1'b1;
        else if (axi_trk_wr_taken_valid && axi_trk_wr_taken_owner == OWNER) wr_open_q <= 1'b0;

        if (send_fire && trk_lb_send.line_index == OWNER) send_open_q <= 1'b1;
        else if (lb_trk_send_done_valid && lb_trk_send_done_owner == OWNER) send_open_q <= 1'b0;

        if (completion_here) completed_q <= 1'b1;
        if (compack_here) compack_q <= 1'b1;
        if (ack_abort[index] || (allocated_q && int'(src_q) < AGENTS &&
                                 ras_trk_quarantine[src_q])) begin
          ack_excused_q <= 1'b1;
        end
        if ((send_fire && trk_lb_send.line_index == OWNER) || rsp_here) sent_q <= 1'b1;

        if ((result_here && !dir_trk_result.replay && !dir_trk_result.stale &&
             op_q inside {REQ_WRITEBACK_FULL, REQ_WRITEBACK_PARTIAL, REQ_WRITE_NOSNP}) ||
            (done_here && snp_trk_done.got_data && !req_is_amo(op_q)) ||
            (alc_trk_installed_valid && alc_trk_installed_trk == TRK_W'(index) &&
             alc_trk_installed_writeback)) begin
          write_owed_q <= 1'b1;
        end
        if (axi_trk_wr_taken_valid && axi_trk_wr_taken_owner == OWNER) write_taken_q <= 1'b1;
      end
    end

    // Allocation and retire pairing
    alloc_when_free :
    assert property (@(posedge clk) disable iff (!rst_n) alloc_here |-> !allocated_q)
    else $error("tracker %0d: allocated while in use", index);

    retire_once :
    assert property (@(posedge clk) disable iff (!rst_n) trk_retire[index] |-> allocated_q)
    else $error("tracker %0d: retired without an allocation", index);

    // One lookup in flight per entry
    lookup_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      lookup_fire && trk_dir_lookup.owner == OWNER |-> allocated_q && !lookup_open_q)
    else $error("tracker %0d: second lookup in flight", index);

    result_expected :
    assert property (@(posedge clk) disable iff (!rst_n) result_here |-> lookup_open_q)
    else $error("tracker %0d: lookup result without a lookup", index);

    // Outgoing requests only from a live entry, one at a time per port
    rd_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_fire && trk_axi_rd.owner == OWNER |-> allocated_q && !rd_open_q)
    else $error("tracker %0d: memory read while another is open", index);

    wr_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_fire && trk_axi_wr.owner == OWNER |-> allocated_q && !wr_open_q)
    else $error("tracker %0d: memory write while another is open", index);

    send_single :
    assert property (@(posedge clk) disable iff (!rst_n)
      send_fire && trk_lb_send.line_index == OWNER |-> allocated_q && !send_open_q)
    else $error("tracker %0d: line send while another is open", index);

    always_ff @(posedge clk) begin
      if (send_fire && trk_lb_send.line_index == OWNER) sent_home_q <= trk_lb_send.home_id;
      else if (rsp_here) sent_home_q <= trk_egr_rsp.home_id;
    end

    rsp_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      rsp_here |-> allocated_q && trk_egr_rsp.dest == src_q)
    else $error("tracker %0d: response from an idle entry or to the wrong agent", index);

    // A message carries the tracker's home ID or a line block's, and only one that needs
    // a CompAck carries a line block's.
    home_id_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((send_fire && trk_lb_send.line_index == OWNER) || rsp_here) |->
        ((send_fire && trk_lb_send.line_index == OWNER ? trk_lb_send.home_id :
          trk_egr_rsp.home_id) == OWNER) ||
        (op_q inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE} &&
         int'(send_fire && trk_lb_send.line_index == OWNER ? trk_lb_send.home_id :
              trk_egr_rsp.home_id) >= BLOCK_BASE &&
         int'(send_fire && trk_lb_send.line_index == OWNER ? trk_lb_send.home_id :
              trk_egr_rsp.home_id) < BLOCK_BASE + LINE_BLOCKS))
    else $error("tracker %0d: message with home ID of neither the tracker nor a line block",
                index);

    // An atomic whose recall was reported lost has no good copy of its line, so it must
    // ask for a poisoned install, which the line cache never places in a slot.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        recall_q      <= 1'b0;
        recall_lost_q <= 1'b0;
      end else if (alloc_here) begin
        recall_q      <= 1'b0;
        recall_lost_q <= 1'b0;
      end else begin
        if (result_here && !dir_trk_result.replay) begin
          recall_q <= dir_trk_result.snoop && dir_trk_result.snoop_op == SNP_RECALL;
        end
        if (done_here && snp_trk_done.lost && recall_q && op_q == REQ_ATOMIC) begin
          recall_lost_q <= 1'b1;
        end
      end
    end

    lost_recall_not_installed :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk_alc_install_valid && trk_alc_install.trk == TRK_W'(index) && recall_lost_q |->
        trk_alc_install.poison)
    else $error("tracker %0d: atomic whose recall was lost installs its line", index);

    // Nothing owed at retire
    retire_complete :
    assert property (@(posedge clk) disable iff (!rst_n) trk_retire[index] |-> completed_q)
    else $error("tracker %0d: %s retired without a completion", index, op_q.name());

    retire_compack :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk_retire[index] && trk_haz_free[index] &&
        op_q inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE} |->
        compack_q || ack_excused_q)
    else $error("tracker %0d: retired before its CompAck", index);

    // Only a tracker whose message carried a line block's home ID passes its wait.
    retire_pass_block :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk_retire[index] && !trk_haz_free[index] |->
        sent_q && !compack_q && int'(sent_home_q) >= BLOCK_BASE)
    else $error("tracker %0d: passed a CompAck wait without a line block", index);

    retire_write_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk_retire[index] |-> !wr_open_q && (!write_owed_q || write_taken_q))
    else $error("tracker %0d: retired before its memory write was taken", index);

    retire_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk_retire[index] |-> !lookup_open_q && !snoop_open_q && !rd_open_q && !send_open_q)
    else $error("tracker %0d: retired with a lookup, snoop, read or send open", index);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
