// Line buffers: one line per tracker and victim entry, two beats each, held in two beat
// banks. Data-in beats (registered at din_fire, applied on the owner's accept) and AXI
// R beats are ranked byte by byte, so write data wins over snoop-dirty data, which wins
// over memory data, whatever the arrival order. An R beat that meets data-in in its
// bank waits in that bank's memory skid register. A send reads both beats in one cycle
// into an output slot and goes to egress as one two-beat message. A W read returns its
// beat to the memory port exactly three cycles after the handshake.

module lhn_linebuf
  import lhn_cfg_pkg::*;
  import lhn_pkg::*;
  import lhn_linebuf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation
    input logic ing_alloc_valid,
    input trk_t ing_alloc_id,
    input logic   vic_lb_clear_valid,
    input owner_t vic_lb_clear_line,

    // reduction operand lines, cleared when their DBID leaves
    input logic   trk_lb_clear_valid,
    input owner_t trk_lb_clear_line,

    // lines given up by their trackers, poisoned with every byte written
    input logic [OWNERS-1:0] trk_lb_poison,
    // lines written with every byte, poisoned in each beat that data-in did not fill
    input logic [OWNERS-1:0] trk_lb_gaps,
    // lines written with every byte, each beat with its own poison
    input logic [OWNERS-1:0] trk_lb_whole,

    // data-in
    input logic     din_fire,
    input din_msg_t din_msg,
    input logic     snp_lb_din_accept,
    input logic     trk_lb_din_accept,

    // memory read beats
    input  logic      axi_lb_rbeat_valid,
    output logic      lb_axi_rbeat_ready,
    input  lb_rbeat_t axi_lb_rbeat,
    output logic      lb_axi_rlast_skid,
    output logic      lb_axi_rlast_release,
    input  logic      axi_lb_rd_done_valid,
    input  owner_t    axi_lb_rd_done_owner,
    input  logic      axi_lb_rd_done_error,

    // line sends
    input  logic     trk_lb_send_valid,
    output logic     lb_trk_send_ready,
    input  lb_send_t trk_lb_send,
    output logic     lb_trk_send_done_valid,
    output owner_t   lb_trk_send_done_owner,

    // data-out
    output logic  lb_egr_dout_valid,
    input  logic  egr_lb_dout_ready,
    output dout_t lb_egr_dout,

    // memory write data
    input  logic      axi_lb_wread_valid,
    output logic      lb_axi_wread_ready,
    input  lb_wread_t axi_lb_wread,
    output logic      lb_axi_wdata_valid,
    output lb_wdata_t lb_axi_wdata,

    // atomic line cache: install and operand reads, and line copies into a cleared line
    input  logic                   alc_lb_read_valid,
    output logic                   lb_alc_read_ready,
    input  owner_t                 alc_lb_read_line,
    output logic                   lb_alc_read_valid,
    output beat_data_t [BEATS-1:0] lb_alc_read_data,
    output beat_mask_t [BEATS-1:0] lb_alc_read_mask,
    output logic       [BEATS-1:0] lb_alc_read_poison,
    input  logic                   alc_lb_clear_valid,
    input  owner_t                 alc_lb_clear_line,
    input  logic                   alc_lb_copy_valid,
    output logic                   lb_alc_copy_ready,
    input  lb_copy_t               alc_lb_copy,

    // beats as they are applied, and the beat poison and full dirty masks of the
    // tracker lines, for the operand of a head atomic
    output logic                         lb_alc_din_valid,
    output din_t                         lb_alc_din,
    output logic                         lb_alc_rbeat_valid,
    output lb_rbeat_t                    lb_alc_rbeat,
    output logic [BEATS-1:0][TRACKERS-1:0] lb_alc_poison,
    output logic [BEATS-1:0][TRACKERS-1:0] lb_alc_dirty_full,

    // error events
    output logic       lb_ras_evt_valid,
    output evt_t       lb_ras_evt,
    output evt_count_t lb_ras_evt_count
);

  localparam int DOUT_COUNT_W = $clog2(DOUT_SLOTS + 1);

  // Out of reset
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Data-in beat, registered at the port
  logic  din_valid_a_q;
  logic  din_payload_parity_a_q;
  din_t  din_a;
  logic  din_applied_a;
  logic  din_payload_bad_a;
  rank_e din_rank_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      din_valid_a_q <= 1'b0;
    end else begin
      din_valid_a_q <= din_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (din_fire) begin
      din_payload_parity_a_q <= din_msg.payload_parity;
      din_a                  <= din_msg.din;
    end
  end

  assign din_applied_a     = din_valid_a_q && (snp_lb_din_accept || trk_lb_din_accept);
  assign din_payload_bad_a = din_payload_parity(din_a) != din_payload_parity_a_q;
  assign din_rank_a        = (din_a.kind == DIN_WRITE) ? RANK_WRITE : RANK_SNOOP;

  // The units that accept a beat check its header parity
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_din_header_parity;
  assign unused_din_header_parity = din_msg.header_parity;
  /* verilator lint_on UNUSEDSIGNAL */

  // Memory beats
  // A registered data-in beat holds its bank whether or not it is accepted, so the late
  // accept signals stay off these paths. A memory beat that finds its bank taken by
  // data-in, or its skid register full, goes into the skid register, which is written
  // in the next cycle without data-in in the bank. R is refused only while the skid is
  // full and data-in still holds the bank. A last beat is also refused while beat 0
  // waits in its skid, so both beats are in the RAM pipe when the last one is.
  logic      [BEATS-1:0] din_bank;
  logic      [BEATS-1:0] rskid_valid_q;
  lb_rbeat_t             rskid_q       [BEATS];
  logic      [BEATS-1:0] rskid_drain;
  logic      [BEATS-1:0] rskid_load;
  logic      [BEATS-1:0] rbeat_direct;
  logic                  rbeat_fire;

  for (genvar b = 0; b < BEATS; b++) begin : gen_rskid
    assign din_bank[b] = din_valid_a_q && (din_a.beat == 1'(b));
    assign rskid_drain[b] = rskid_valid_q[b] && !din_bank[b];
    assign rbeat_direct[b] = rbeat_fire && (axi_lb_rbeat.beat == 1'(b)) && !din_bank[b] &&
        !rskid_valid_q[b];
    assign rskid_load[b]   = rbeat_fire && (axi_lb_rbeat.beat == 1'(b)) &&
        (din_bank[b] || rskid_valid_q[b]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rskid_valid_q[b] <= 1'b0;
      end else if (rskid_load[b] || rskid_drain[b]) begin
        rskid_valid_q[b] <= rskid_load[b];
      end
    end

    always_ff @(posedge clk) begin
      if (rskid_load[b]) begin
        rskid_q[b] <= axi_lb_rbeat;
      end
    end
  end

  // A bank is blocked while its skid is full and data-in holds it. The flag is formed
  // a cycle early from the data-in port, because the ready also reaches the line
  // cache's operand registers and must come from flops.
  logic [BEATS-1:0] din_bank_next;
  logic [BEATS-1:0] rskid_valid_next;
  logic [BEATS-1:0] rbank_blocked_q;

  for (genvar b = 0; b < BEATS; b++) begin : gen_rbank_blocked
    assign din_bank_next[b]    = din_fire && (din_msg.din.beat == 1'(b));
    assign rskid_valid_next[b] = rskid_load[b] || (rskid_valid_q[b] && !rskid_drain[b]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbank_blocked_q <= '0;
    end else if ((rbank_blocked_q != '0) || (din_bank_next != '0)) begin
      rbank_blocked_q <= rskid_valid_next & din_bank_next;
    end
  end

  assign lb_axi_rbeat_ready = active_q && !rbank_blocked_q[0] &&
      !(axi_lb_rbeat.beat && rbank_blocked_q[1]);
  assign rbeat_fire = axi_lb_rbeat_valid && lb_axi_rbeat_ready;

  // The memory port sends a read's done once its last beat (beat 1) is written
  assign lb_axi_rlast_skid = rskid_load[1];
  assign lb_axi_rlast_release = rskid_drain[1];

  // Operand line clears are registered, because they come from the tracker's response
  // grant too late for the rank enables. A bank reads the line as cleared in the next
  // cycle and clears its flops then, so the delay cannot be seen.
  logic   operand_clear_valid_q;
  owner_t operand_clear_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      operand_clear_valid_q <= 1'b0;
    end else begin
      operand_clear_valid_q <= trk_lb_clear_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_lb_clear_valid) begin
      operand_clear_line_q <= trk_lb_clear_line;
    end
  end

  // Line cache copies take a bank only when no data-in or memory beat wants it
  logic copy_fire;

  assign lb_alc_copy_ready = active_q && !din_bank[alc_lb_copy.beat] &&
      !rskid_valid_q[alc_lb_copy.beat] &&
      !(axi_lb_rbeat_valid && (axi_lb_rbeat.beat == alc_lb_copy.beat));
  assign copy_fire = alc_lb_copy_valid && lb_alc_copy_ready;

  // Read port arbitration. A merge in either skid register blocks sends and W reads
  // for the cycle, because neither ready may look at which bank it would need. Sends
  // and W reads alternate when both wait.
  logic   [       BEATS-1:0] merge_busy;
  logic                      ports_free;
  logic                      slot_free;
  logic                      wread_turn_q;
  logic                      send_fire;
  logic                      wread_fire;
  owner_t                    read_line;
  logic   [DOUT_COUNT_W-1:0] dout_count;
  logic                      send_valid_r1_q;
  logic                      send_valid_r2_q;

  assign ports_free = !(|merge_busy);
  assign slot_free = int'(dout_count) + int'(send_valid_r1_q) + int'(send_valid_r2_q) < DOUT_SLOTS;

  // A line cache read that was refused takes the next free port cycle ahead of sends
  // and W reads. Reductions read their operand here at up to one line every two
  // cycles, and a steady stream of sends must not starve them.
  logic alc_turn_q;

  assign lb_trk_send_ready = active_q && ports_free && slot_free && !alc_turn_q
      && !(wread_turn_q && axi_lb_wread_valid);
  assign lb_axi_wread_ready = active_q && ports_free && !alc_turn_q
      && !(!wread_turn_q && trk_lb_send_valid && slot_free);

  assign send_fire = trk_lb_send_valid && lb_trk_send_ready;
  assign wread_fire = axi_lb_wread_valid && lb_axi_wread_ready;

  // Line cache reads come last, in a cycle that no send or W read wants, unless they
  // hold the turn
  logic install_fire;

  assign lb_alc_read_ready = active_q && ports_free &&
      (alc_turn_q || (!trk_lb_send_valid && !axi_lb_wread_valid));
  assign install_fire = alc_lb_read_valid && lb_alc_read_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alc_turn_q <= 1'b0;
    end else begin
      alc_turn_q <= alc_lb_read_valid && !lb_alc_read_ready;
    end
  end

  // The banks look up the line cache's line apart from the send or W read line and
  // pick it when neither fires, so its late request meets only that pick
  logic read_alc;

  assign read_alc  = !(send_fire || wread_fire);
  assign read_line = send_fire ? trk_lb_send.line_index : axi_lb_wread.owner;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wread_turn_q <= 1'b0;
    end else if (send_fire || wread_fire) begin
      wread_turn_q <= send_fire;
    end
  end

  // Beat banks
  beat_data_t read_data_r2        [BEATS];
  beat_mask_t read_strb_r2        [BEATS];
  beat_mask_t read_mask_r2        [BEATS];
  logic       read_poison_r2      [BEATS];
  logic       read_written_poison_r2[BEATS];
  logic       ecc_valid_m1        [BEATS];
  logic       ecc_uncorrectable_m1[BEATS];
  owner_t     ecc_line_m1         [BEATS];
  word_idx_t  ecc_word_m1         [BEATS];
  syndrome_t  ecc_syndrome_m1     [BEATS];
  logic       [OWNERS-1:0] line_poison[BEATS];
  logic       [OWNERS-1:0] line_dirty_full[BEATS];

  for (genvar b = 0; b < BEATS; b++) begin : gen_bank
    logic       din_here;
    logic       rbeat_here;
    owner_t     rbeat_owner;
    beat_data_t rbeat_data;
    logic       rbeat_poison;
    logic       copy_here;
    logic       apply_valid;
    logic       read_valid;

    assign din_here = din_bank[b];
    assign rbeat_here = rskid_drain[b] || rbeat_direct[b];
    assign rbeat_owner = rskid_valid_q[b] ? rskid_q[b].owner : axi_lb_rbeat.owner;
    assign rbeat_data = rskid_valid_q[b] ? rskid_q[b].data : axi_lb_rbeat.data;
    assign rbeat_poison = rskid_valid_q[b] ? rskid_q[b].poison : axi_lb_rbeat.poison;
    assign copy_here = copy_fire && (alc_lb_copy.beat == 1'(b));
    assign apply_valid = din_here ? din_applied_a : (rbeat_here || copy_here);
    assign read_valid = send_fire || (wread_fire && (axi_lb_wread.beat == 1'(b))) || install_fire;

    lhn_linebuf_bank #(
        .BANK(b)
    ) u_bank (
        .clk                 (clk),
        .rst_n               (rst_n),
        .clear_valid         (ing_alloc_valid),
        .clear_line          (owner_t'(ing_alloc_id)),
        .flush_clear_valid   (alc_lb_clear_valid),
        .flush_clear_line    (alc_lb_clear_line),
        .victim_clear_valid  (vic_lb_clear_valid),
        .victim_clear_line   (vic_lb_clear_line),
        .operand_clear_valid (operand_clear_valid_q),
        .operand_clear_line  (operand_clear_line_q),
        .spoil               (trk_lb_poison),
        .gaps                (trk_lb_gaps),
        .whole               (trk_lb_whole),
        .read_error_valid    (axi_lb_rd_done_valid && axi_lb_rd_done_error),
        .read_error_line     (axi_lb_rd_done_owner),
        .apply_valid         (apply_valid),
        .apply_line          (din_here ? din_a.owner : rbeat_here ? rbeat_owner :
                              alc_lb_copy.line),
        .apply_lookup_line   (din_here ? din_a.owner : rbeat_owner),
        .apply_copy          (!din_here && !rbeat_here),
        .apply_rank          (din_here ? din_rank_a : rbeat_here ? RANK_MEMORY : RANK_WRITE),
        .apply_mask          (din_here ? din_a.mask : '1),
        .apply_data          (din_here ? din_a.data : rbeat_here ? rbeat_data :
                              alc_lb_copy.data),
        .apply_poison        (din_here ? din_a.poison : rbeat_here ? rbeat_poison :
                              alc_lb_copy.poison),
        .apply_poison_force  (din_here && din_payload_bad_a),
        .merge_busy          (merge_busy[b]),
        .read_valid          (read_valid),
        .read_line           (read_line),
        .read_alc_line       (alc_lb_read_line),
        .read_alc            (read_alc),
        .read_data_r2        (read_data_r2[b]),
        .read_strb_r2        (read_strb_r2[b]),
        .read_mask_r2        (read_mask_r2[b]),
        .read_poison_r2      (read_poison_r2[b]),
        .read_written_poison_r2(read_written_poison_r2[b]),
        .ecc_valid_m1        (ecc_valid_m1[b]),
        .ecc_uncorrectable_m1(ecc_uncorrectable_m1[b]),
        .ecc_line_m1         (ecc_line_m1[b]),
        .ecc_word_m1         (ecc_word_m1[b]),
        .ecc_syndrome_m1     (ecc_syndrome_m1[b]),
        .line_poison         (line_poison[b]),
        .line_dirty_full     (line_dirty_full[b])
    );

    assign lb_alc_poison[b]     = line_poison[b][TRACKERS-1:0];
    assign lb_alc_dirty_full[b] = line_dirty_full[b][TRACKERS-1:0];
  end

  // Snoop beats as they are applied, memory beats as they are taken
  assign lb_alc_din_valid   = din_applied_a && din_a.kind != DIN_WRITE;
  assign lb_alc_din         = din_a;
  assign lb_alc_rbeat_valid = rbeat_fire;
  assign lb_alc_rbeat       = axi_lb_rbeat;

  // Read tags
  send_head_t send_r1_q;
  send_head_t send_r2_q;
  logic       wread_valid_r1_q;
  logic       wread_valid_r2_q;
  logic       wread_beat_r1_q;
  logic       wread_beat_r2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_valid_r1_q  <= 1'b0;
      send_valid_r2_q  <= 1'b0;
      wread_valid_r1_q <= 1'b0;
      wread_valid_r2_q <= 1'b0;
    end else begin
      send_valid_r1_q  <= send_fire;
      send_valid_r2_q  <= send_valid_r1_q;
      wread_valid_r1_q <= wread_fire;
      wread_valid_r2_q <= wread_valid_r1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (send_fire) begin
      send_r1_q.line    <= trk_lb_send.line_index;
      send_r1_q.dest    <= trk_lb_send.dest;
      send_r1_q.txn     <= trk_lb_send.txn;
      send_r1_q.home_id <= trk_lb_send.home_id;
      send_r1_q.grant   <= trk_lb_send.grant;
      send_r1_q.poison  <= trk_lb_send.poison;
    end
    if (send_valid_r1_q) begin
      send_r2_q <= send_r1_q;
    end
    if (wread_fire) begin
      wread_beat_r1_q <= axi_lb_wread.beat;
    end
    if (wread_valid_r1_q) begin
      wread_beat_r2_q <= wread_beat_r1_q;
    end
  end

  // Install read result, two cycles after the read
  logic install_valid_r1_q;
  logic install_valid_r2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      install_valid_r1_q <= 1'b0;
      install_valid_r2_q <= 1'b0;
    end else begin
      install_valid_r1_q <= install_fire;
      install_valid_r2_q <= install_valid_r1_q;
    end
  end

  assign lb_alc_read_valid = install_valid_r2_q;

  for (genvar b = 0; b < BEATS; b++) begin : gen_install_out
    assign lb_alc_read_data[b]   = read_data_r2[b];
    assign lb_alc_read_mask[b]   = read_mask_r2[b];
    assign lb_alc_read_poison[b] = read_poison_r2[b];
  end

  // Output slots, reserved when the send reads
  dout_line_t dout_push;
  dout_line_t dout_head;
  logic       dout_push_ready;
  logic       dout_head_valid;
  logic       dout_pop;
  logic       dout_beat_q;

  always_comb begin
    dout_push.head = send_r2_q;
    for (int b = 0; b < BEATS; b++) begin
      dout_push.poison[b] = read_poison_r2[b] || send_r2_q.poison;
      dout_push.data[b]   = read_data_r2[b];
    end
  end

  lhn_fifo #(
      .WIDTH($bits(dout_line_t)),
      .DEPTH(DOUT_SLOTS)
  ) u_dout_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(send_valid_r2_q),
      .push_ready(dout_push_ready),
      .push_data (dout_push),
      .pop_valid (dout_head_valid),
      .pop_ready (dout_pop),
      .pop_data  (dout_head),
      .count     (dout_count)
  );

  // Slots are reserved before the read, so only the bound checker looks at this
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_push_ready;
  assign unused_push_ready = dout_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Data-out, beat 0 then beat 1 of the head slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dout_beat_q <= 1'b0;
    end else if (lb_egr_dout_valid && egr_lb_dout_ready) begin
      dout_beat_q <= !dout_beat_q;
    end
  end

  assign lb_egr_dout_valid   = dout_head_valid;
  assign dout_pop            = dout_head_valid && egr_lb_dout_ready && dout_beat_q;
  assign lb_egr_dout.dest    = dout_head.head.dest;
  assign lb_egr_dout.txn     = dout_head.head.txn;
  assign lb_egr_dout.home_id = dout_head.head.home_id;
  assign lb_egr_dout.grant   = dout_head.head.grant;
  assign lb_egr_dout.beat    = dout_beat_q;
  assign lb_egr_dout.poison  = dout_head.poison[dout_beat_q];
  assign lb_egr_dout.data    = dout_head.data[dout_beat_q];

  // Send done when beat 1 goes to egress. The line itself is free once both beats are
  // read, but the tracker must not retire and hand out its home ID again while the
  // data is still in an output slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_trk_send_done_valid <= 1'b0;
    end else begin
      lb_trk_send_done_valid <= dout_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (dout_pop) begin
      lb_trk_send_done_owner <= dout_head.head.line;
    end
  end

  // Memory write data, three cycles after the W read handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_axi_wdata_valid <= 1'b0;
    end else begin
      lb_axi_wdata_valid <= wread_valid_r2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (wread_valid_r2_q) begin
      lb_axi_wdata.data   <= read_data_r2[wread_beat_r2_q];
      lb_axi_wdata.strb   <= read_strb_r2[wread_beat_r2_q];
      lb_axi_wdata.poison <= read_written_poison_r2[wread_beat_r2_q];
    end
  end

  // Events
  // The record keeps the most severe (uncorrectable, then payload parity, then
  // correctable, bank 0 before bank 1). The strobes count every event, and a kind
  // raised by both banks in one cycle is counted over two cycles.
  logic evt_valid_next;
  evt_t evt_next;

  always_comb begin
    evt_valid_next = 1'b0;
    evt_next       = '0;

    for (int b = BEATS - 1; b >= 0; b--) begin
      if (ecc_valid_m1[b] && !ecc_uncorrectable_m1[b]) begin
        evt_valid_next    = 1'b1;
        evt_next          = '0;
        evt_next.kind     = EVT_LB_CORRECTABLE;
        evt_next.owner    = ecc_line_m1[b];
        evt_next.syndrome = 8'(ecc_syndrome_m1[b]);
        evt_next.detail   = 2'(ecc_word_m1[b]);
      end
    end

    if (din_applied_a && din_payload_bad_a) begin
      evt_valid_next    = 1'b1;
      evt_next          = '0;
      evt_next.kind     = EVT_DIN_PAYLOAD_PARITY;
      evt_next.agent    = din_a.src;
      evt_next.owner    = din_a.owner;
      evt_next.detail   = din_a.kind;
      evt_next.syndrome = 8'({1'b1, din_a.attempt});
    end

    for (int b = BEATS - 1; b >= 0; b--) begin
      if (ecc_valid_m1[b] && ecc_uncorrectable_m1[b]) begin
        evt_valid_next    = 1'b1;
        evt_next          = '0;
        evt_next.kind     = EVT_LB_UNCORRECTABLE;
        evt_next.owner    = ecc_line_m1[b];
        evt_next.syndrome = 8'(ecc_syndrome_m1[b]);
        evt_next.detail   = 2'(ecc_word_m1[b]);
      end
    end
  end

  evt_count_t evt_raised[BEATS+1];

  for (genvar b = 0; b < BEATS; b++) begin : gen_evt_bank
    always_comb begin
      evt_raised[b]                       = '0;
      evt_raised[b][EVT_LB_CORRECTABLE]   = ecc_valid_m1[b] && !ecc_uncorrectable_m1[b];
      evt_raised[b][EVT_LB_UNCORRECTABLE] = ecc_valid_m1[b] && ecc_uncorrectable_m1[b];
    end
  end

  always_comb begin
    evt_raised[BEATS]                         = '0;
    evt_raised[BEATS][EVT_DIN_PAYLOAD_PARITY] = din_applied_a && din_payload_bad_a;
  end

  lhn_evt_merge #(
      .N(BEATS + 1)
  ) u_evt_merge (
      .clk     (clk),
      .rst_n   (rst_n),
      .raised  (evt_raised),
      .strobe_q(lb_ras_evt_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_ras_evt_valid <= 1'b0;
      lb_ras_evt       <= '0;
    end else begin
      lb_ras_evt_valid <= evt_valid_next;
      if (evt_valid_next) begin
        lb_ras_evt <= evt_next;
      end
    end
  end

endmodule
