// Line buffer invariants

module lhn_linebuf_chk
  import lhn_pkg::*;
#(
    parameter int WDATA_LATENCY = 3
) (
    input logic clk,
    input logic rst_n,

    // allocation
    input logic ing_alloc_valid,
    input trk_t ing_alloc_id,

    // data-in beat at the apply stage
    input logic din_valid_a,
    input logic din_beat_a,
    input logic din_applied_a,

    // memory beats, their skid registers and the read done
    input logic               rbeat_fire,
    input logic               rbeat_beat,
    input logic   [BEATS-1:0] rskid_valid,
    input owner_t [BEATS-1:0] rskid_owner,
    input logic   [BEATS-1:0] rskid_load,
    input logic   [BEATS-1:0] rskid_drain,
    input logic   [BEATS-1:0] rbeat_write,
    input logic   [BEATS-1:0] rbank_blocked,
    input logic               rd_done_valid,
    input owner_t             rd_done_owner,

    // per bank: apply, write pipe and read port
    input logic   [BEATS-1:0] apply_valid,
    input owner_t [BEATS-1:0] apply_line,
    input logic   [BEATS-1:0] enter_a,
    input logic   [BEATS-1:0] valid_i,
    input owner_t [BEATS-1:0] line_i,
    input logic   [BEATS-1:0] valid_m1,
    input owner_t [BEATS-1:0] line_m1,
    input logic   [BEATS-1:0] valid_m2,
    input owner_t [BEATS-1:0] line_m2,
    input logic   [BEATS-1:0] ram_wr_en,
    input owner_t [BEATS-1:0] ram_wr_line,
    input logic   [BEATS-1:0] merge_busy,
    input logic   [BEATS-1:0] read_valid,

    // per bank and line: byte ranks, data-in and memory poison, beat poison
    input lhn_linebuf_pkg::beat_rank_t                         rank_bank0   [OWNERS],
    input lhn_linebuf_pkg::beat_rank_t                         rank_bank1   [OWNERS],
    input logic                        [BEATS-1:0][OWNERS-1:0] din_poison,
    input logic                        [BEATS-1:0][OWNERS-1:0] memory_poison,
    input logic                        [BEATS-1:0][OWNERS-1:0] line_poison,

    // sends and W reads
    input logic   send_fire,
    input owner_t send_line,
    input logic   wread_fire,
    input logic   send_done_valid,
    input owner_t send_done_owner,
    input logic   dout_push_valid,
    input logic   dout_push_ready,
    input logic   dout_valid,
    input logic   dout_ready,
    input logic   dout_beat,
    input logic   wdata_valid,

    // readies
    input logic rbeat_ready,
    input logic send_ready,
    input logic wread_ready
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  // Nothing is taken while the unit is in reset. The first clock edge samples the start
  // state, which a simulator leaves unreset when the reset input is already low at time
  // zero, so this check starts at the second edge.
  // verilator lint_off PROCASSINIT
  // The declared start value marks the first edge
  logic started = 1'b0;
  // verilator lint_on PROCASSINIT

  always @(posedge clk) begin
    started <= 1'b1;
  end

  ready_low_in_reset :
  assert property (@(posedge clk) started && !rst_n |-> !rbeat_ready && !send_ready && !wread_ready)
  else $error("linebuf: ready high in reset");

  // Data-in always owns its bank
  din_never_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) din_applied_a |-> apply_valid[din_beat_a])
  else $error("linebuf: applied data-in beat did not reach its bank");

  // A memory beat is written only where data-in is not, it never overwrites a waiting
  // beat, and a last beat is taken only once beat 0 has left its skid.
  for (genvar b = 0; b < BEATS; b++) begin : gen_rskid
    rbeat_bank_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        rbeat_write[b] |-> !(din_valid_a && (din_beat_a == 1'(b))))
    else $error("linebuf: memory beat written in bank %0d held by data-in", b);

    rskid_no_overwrite :
    assert property (@(posedge clk) disable iff (!rst_n)
        rskid_load[b] && rskid_valid[b] |-> rskid_drain[b])
    else $error("linebuf: bank %0d memory skid overwritten", b);

    // The done goes to the tracker, which may read the line two cycles later
    rd_done_after_skid :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_done_valid |-> !(rskid_valid[b] && rskid_owner[b] == rd_done_owner))
    else $error("linebuf: read done for line %0d while its beat waits in bank %0d skid",
                rd_done_owner, b);
  end

  // The early blocked flags match the skid and data-in state they stand for
  rbank_blocked_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbank_blocked == (rskid_valid & {din_valid_a && din_beat_a, din_valid_a && !din_beat_a}))
  else $error("linebuf: memory bank blocked flags %b do not match", rbank_blocked);

  rlast_behind_beat0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbeat_fire && rbeat_beat |-> !rskid_valid[0] || rskid_drain[0])
  else $error("linebuf: last memory beat taken while beat 0 waits");

  // Sends and W reads never both
  one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(send_fire && wread_fire))
  else $error("linebuf: send and W read in one cycle");

  for (genvar b = 0; b < BEATS; b++) begin : gen_bank

    // Skid register: every ranked beat reaches the RAM exactly three cycles later,
    // so the skid never holds a beat over and can never overflow.
    skid_never_overflows :
    assert property (@(posedge clk) disable iff (!rst_n)
        enter_a[b] |-> ##3 (ram_wr_en[b] && (ram_wr_line[b] == $past(
        apply_line[b], 3
    ))))
    else $error("linebuf: bank %0d beat did not reach the RAM in time", b);

    skid_no_stray_write :
    assert property (@(posedge clk) disable iff (!rst_n) ram_wr_en[b] |-> $past(enter_a[b], 3))
    else $error("linebuf: bank %0d RAM write without a ranked beat", b);

    one_read_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) !(merge_busy[b] && read_valid[b]))
    else $error("linebuf: bank %0d read port used twice", b);

    apply_line_known :
    assert property (@(posedge clk) disable iff (!rst_n)
        apply_valid[b] |-> (int'(apply_line[b]) < OWNERS))
    else $error("linebuf: bank %0d beat for line %0d", b, apply_line[b]);

    // Memory poison shows exactly while memory supplies a byte of the beat
    logic [OWNERS-1:0] dirty_full;

    always_comb begin
      for (int line = 0; line < OWNERS; line++) begin
        dirty_full[line] = 1'b1;
        for (int i = 0; i < BEAT_BYTES; i++) begin
          if ((b == 0 ? rank_bank0[line][i] : rank_bank1[line][i]) <
              lhn_linebuf_pkg::RANK_SNOOP) begin
            dirty_full[line] = 1'b0;
          end
        end
      end
    end

    memory_poison_under_dirty :
    assert property (@(posedge clk) disable iff (!rst_n)
        line_poison[b] == (din_poison[b] | (memory_poison[b] & ~dirty_full)))
    else $error("linebuf: bank %0d beat poison does not follow its bytes", b);

    // A line is handed to a new tracker only once its writes have landed
    alloc_after_writes :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_alloc_valid |-> !(
            (enter_a[b] && (apply_line[b] == owner_t'(ing_alloc_id)))
            || (valid_i[b] && (line_i[b] == owner_t'(ing_alloc_id)))
            || (valid_m1[b] && (line_m1[b] == owner_t'(ing_alloc_id)))
            || (valid_m2[b] && (line_m2[b] == owner_t'(ing_alloc_id)))))
    else $error("linebuf: line %0d allocated with a write in flight", ing_alloc_id);
  end

  // Send done exactly once per send, in send order, after its beat 1 went to egress.
  // Sends in flight are kept in a small ring.
  localparam int SENDS_MAX = 8;
  localparam int RING_W = $clog2(SENDS_MAX);

  owner_t              send_ring  [SENDS_MAX];
  logic   [  RING_W:0] sends_open;
  logic   [RING_W-1:0] ring_head;
  logic   [RING_W-1:0] ring_tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sends_open <= '0;
      ring_head  <= '0;
      ring_tail  <= '0;
    end else begin
      if (send_fire) begin
        send_ring[ring_tail] <= send_line;
        ring_tail <= ring_tail + 1'b1;
      end
      if (send_done_valid) begin
        ring_head <= ring_head + 1'b1;
      end
      sends_open <= sends_open + (RING_W + 1)'(send_fire) - (RING_W + 1)'(send_done_valid);
    end
  end

  send_done_after_send :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_done_valid |-> (sends_open != '0) && (send_done_owner == send_ring[ring_head]))
  else $error("linebuf: send done without its send, or out of order");

  send_done_after_beat1 :
  assert property (@(posedge clk) disable iff (!rst_n) send_done_valid |-> $past(
      dout_valid && dout_ready && dout_beat
  ))
  else $error("linebuf: send done before beat 1 left");

  sends_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) int'(sends_open) < SENDS_MAX)
  else $error("linebuf: too many sends without done");

  // Output slots are reserved before the read
  dout_slot_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) dout_push_valid |-> dout_push_ready)
  else $error("linebuf: data-out slot overflow");

  dout_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      dout_valid && dout_ready && !dout_beat |=> dout_valid && dout_beat)
  else $error("linebuf: data-out beat 1 not offered after beat 0");

  // Fixed W data latency
  wdata_follows :
  assert property (@(posedge clk) disable iff (!rst_n) wread_fire |-> ##WDATA_LATENCY wdata_valid)
  else $error("linebuf: W data late");

  wdata_only_after_wread :
  assert property (@(posedge clk) disable iff (!rst_n) wdata_valid |-> $past(
      wread_fire, WDATA_LATENCY
  ))
  else $error("linebuf: W data without a W read");

endmodule
