// Memory port rules: AXI handshakes and burst shape, ID use, per-line ordering
// and the tracker-side pairing of requests with their completions. We keep our
// own table of outstanding IDs and lines from the AXI ports.

module lhn_axi_chk
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     trk_axi_rd_valid,
    input logic     axi_trk_rd_ready,
    input axi_req_t trk_axi_rd,
    input logic     trk_axi_wr_valid,
    input logic     axi_trk_wr_ready,
    input axi_req_t trk_axi_wr,

    input logic   axi_trk_rd_done_valid,
    input owner_t axi_trk_rd_done_owner,
    input logic   axi_trk_rd_done_error,
    input logic   axi_trk_wr_taken_valid,
    input owner_t axi_trk_wr_taken_owner,

    input logic      axi_lb_rbeat_valid,
    input logic      lb_axi_rbeat_ready,
    input lb_rbeat_t axi_lb_rbeat,
    input logic      axi_lb_wread_valid,
    input logic      lb_axi_wread_ready,
    input lb_wread_t axi_lb_wread,

    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wuser,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,
    input logic [           1:0] m_axi_bresp,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [           1:0] m_axi_rresp,
    input logic                  m_axi_rlast,
    input logic                  m_axi_ruser,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,

    input logic axi_ras_evt_valid,
    input evt_t axi_ras_evt,

    // write ID lookups inside the port
    input logic [AXI_WRITES-1:0] write_admit_hit,
    input logic [AXI_WRITES-1:0] write_check_hit
);

  // Assertions are disabled by the asynchronous reset on purpose
  // verilator lint_off SYNCASYNCNET

  localparam int IDS = 2 ** AXI_ID_W;
  localparam int OWNER_IDS = 2 ** $bits(owner_t);
  localparam logic [7:0] BURST_LEN = 8'(BEATS - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic  ar_fire;
  logic  aw_fire;
  logic  w_fire;
  logic  r_fire;
  logic  b_fire;
  line_t ar_line;
  line_t aw_line;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;
  assign ar_line = m_axi_araddr[AXI_ADDR_W-1:LINE_OFFSET_W];
  assign aw_line = m_axi_awaddr[AXI_ADDR_W-1:LINE_OFFSET_W];

  // Handshakes
  lhn_handshake_chk #(
      .WIDTH(AXI_ID_W + AXI_ADDR_W + 8 + 3 + 2)
  ) ar_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data ({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst})
  );

  lhn_handshake_chk #(
      .WIDTH(AXI_ID_W + AXI_ADDR_W + 8 + 3 + 2)
  ) aw_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst})
  );

  lhn_handshake_chk #(
      .WIDTH(AXI_DATA_W + AXI_STRB_W + 2)
  ) w_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_wuser})
  );

  lhn_handshake_chk #(
      .WIDTH(AXI_ID_W + AXI_DATA_W + 2 + 2)
  ) r_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_rvalid),
      .ready(m_axi_rready),
      .data ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_ruser})
  );

  lhn_handshake_chk #(
      .WIDTH(AXI_ID_W + 2)
  ) b_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_bvalid),
      .ready(m_axi_bready),
      .data ({m_axi_bid, m_axi_bresp})
  );

  lhn_handshake_chk #(
      .WIDTH($bits(axi_req_t))
  ) rd_request_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(trk_axi_rd_valid),
      .ready(axi_trk_rd_ready),
      .data (trk_axi_rd)
  );

  lhn_handshake_chk #(
      .WIDTH($bits(axi_req_t))
  ) wr_request_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(trk_axi_wr_valid),
      .ready(axi_trk_wr_ready),
      .data (trk_axi_wr)
  );

  lhn_handshake_chk #(
      .WIDTH($bits(lb_rbeat_t))
  ) rbeat_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(axi_lb_rbeat_valid),
      .ready(lb_axi_rbeat_ready),
      .data (axi_lb_rbeat)
  );

  lhn_handshake_chk #(
      .WIDTH($bits(lb_wread_t))
  ) wread_handshake (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(axi_lb_wread_valid),
      .ready(lb_axi_wread_ready),
      .data (axi_lb_wread)
  );

  // Burst shape
  ar_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arlen == BURST_LEN && m_axi_arsize == BURST_SIZE &&
                      m_axi_arburst == BURST_INCR && m_axi_araddr[LINE_OFFSET_W-1:0] == '0 &&
                      int'(m_axi_arid) < AXI_READS)
  else $error("axi: AR id %0d addr %0h not a one-line burst", m_axi_arid, m_axi_araddr);

  aw_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awlen == BURST_LEN && m_axi_awsize == BURST_SIZE &&
                      m_axi_awburst == BURST_INCR && m_axi_awaddr[LINE_OFFSET_W-1:0] == '0 &&
                      int'(m_axi_awid) < AXI_WRITES)
  else $error("axi: AW id %0d addr %0h not a one-line burst", m_axi_awid, m_axi_awaddr);

  // WLAST on the second beat of every burst
  logic w_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= 1'b0;
    end else if (w_fire) begin
      w_beat_q <= !w_beat_q;
    end
  end

  wlast_on_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast == w_beat_q)
  else $error("axi: WLAST %0b on beat %0d", m_axi_wlast, w_beat_q);

  // Read IDs outstanding
  logic [IDS-1:0] read_busy_q;
  logic [IDS-1:0] read_beat_q;
  int             reads_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_busy_q <= '0;
      read_beat_q <= '0;
      reads_q     <= 0;
    end else begin
      if (ar_fire) begin
        read_busy_q[m_axi_arid] <= 1'b1;
        read_beat_q[m_axi_arid] <= 1'b0;
      end
      if (r_fire) begin
        read_beat_q[m_axi_rid] <= 1'b1;
        if (m_axi_rlast) begin
          read_busy_q[m_axi_rid] <= 1'b0;
        end
      end
      reads_q <= reads_q + int'(ar_fire) - int'(r_fire && m_axi_rlast);
    end
  end

  ar_id_not_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !read_busy_q[m_axi_arid])
  else $error("axi: AR reuses read ID %0d still outstanding", m_axi_arid);

  reads_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) reads_q <= AXI_READS)
  else $error("axi: %0d reads outstanding", reads_q);

  r_id_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> read_busy_q[m_axi_rid])
  else $error("axi: R for read ID %0d not outstanding", m_axi_rid);

  rlast_on_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid |-> m_axi_rlast == read_beat_q[m_axi_rid])
  else $error("axi: RLAST %0b for read ID %0d out of place", m_axi_rlast, m_axi_rid);

  // Write IDs outstanding, with the line each one carries
  int    write_count_q[IDS];
  line_t write_line_q [IDS];
  int    writes_q;
  int    w_bursts_q;
  int    b_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        write_count_q[id] <= 0;
      end
      writes_q   <= 0;
      w_bursts_q <= 0;
      b_seen_q   <= 0;
    end else begin
      for (int id = 0; id < IDS; id++) begin
        write_count_q[id] <= write_count_q[id] + int'(aw_fire && m_axi_awid == AXI_ID_W'(id)) -
            int'(b_fire && m_axi_bid == AXI_ID_W'(id));
      end
      writes_q   <= writes_q + int'(aw_fire) - int'(b_fire);
      w_bursts_q <= w_bursts_q + int'(w_fire && m_axi_wlast);
      b_seen_q   <= b_seen_q + int'(b_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      write_line_q[m_axi_awid] <= aw_line;
    end
  end

  writes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) writes_q <= AXI_WRITES)
  else $error("axi: %0d writes outstanding", writes_q);

  b_id_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid |-> write_count_q[m_axi_bid] > 0)
  else $error("axi: B for write ID %0d not outstanding", m_axi_bid);

  b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> w_bursts_q > b_seen_q)
  else $error("axi: B before its write data");

  // Per-line ordering
  logic aw_line_elsewhere;
  logic ar_line_in_flight;

  always_comb begin
    aw_line_elsewhere = 1'b0;
    ar_line_in_flight = 1'b0;
    for (int id = 0; id < IDS; id++) begin
      if (write_count_q[id] > 0 && write_line_q[id] == aw_line && m_axi_awid != AXI_ID_W'(id)) begin
        aw_line_elsewhere = 1'b1;
      end
      if (write_count_q[id] > 0 && write_line_q[id] == ar_line) begin
        ar_line_in_flight = 1'b1;
      end
    end
  end

  aw_same_line_same_id :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_line_elsewhere)
  else $error("axi: write of line %0h on ID %0d while another ID has it", aw_line, m_axi_awid);

  aw_id_keeps_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_fire && write_count_q[m_axi_awid] > 0 |-> write_line_q[m_axi_awid] == aw_line)
  else $error("axi: write ID %0d reused for another line", m_axi_awid);

  one_busy_id_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      write_admit_hit
  ) && $onehot0(
      write_check_hit
  ))
  else $error("axi: a line matches several busy write IDs");

  ar_after_write_b :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_line_in_flight)
  else $error("axi: read of line %0h while a write to it is in flight", ar_line);

  // Writes taken from the trackers, held until their B
  // A write counts from the cycle after the port takes it, before it has an AW, so
  // a read offered on AR must not find its line here. A write taken while the read
  // is already offered is later than the read and is not held against it.
  localparam int HELD_WRITES = AXI_WRITES + 4;

  logic  [HELD_WRITES-1:0] held_valid_q;
  line_t                   held_line_q        [HELD_WRITES];
  logic                    held_overflow_q;
  logic                    held_b_unmatched_q;
  logic                    ar_offered_q;
  logic                    ar_first;
  logic                    ar_line_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q       <= '0;
      held_overflow_q    <= 1'b0;
      held_b_unmatched_q <= 1'b0;
    end else begin
      automatic logic [HELD_WRITES-1:0] valid = held_valid_q;
      automatic logic placed = 1'b0;
      automatic logic removed = 1'b0;
      if (b_fire) begin
        for (int entry = 0; entry < HELD_WRITES; entry++) begin
          if (!removed && held_valid_q[entry] &&
              held_line_q[entry] == write_line_q[m_axi_bid]) begin
            valid[entry] = 1'b0;
            removed = 1'b1;
          end
        end
        held_b_unmatched_q <= !removed;
      end else begin
        held_b_unmatched_q <= 1'b0;
      end
      if (trk_axi_wr_valid && axi_trk_wr_ready) begin
        for (int entry = 0; entry < HELD_WRITES; entry++) begin
          if (!placed && !held_valid_q[entry]) begin
            valid[entry] = 1'b1;
            held_line_q[entry] <= trk_axi_wr.line;
            placed = 1'b1;
          end
        end
        held_overflow_q <= !placed;
      end
      held_valid_q <= valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_offered_q <= 1'b0;
    end else begin
      ar_offered_q <= m_axi_arvalid && !m_axi_arready;
    end
  end

  assign ar_first = m_axi_arvalid && !ar_offered_q;

  always_comb begin
    ar_line_held = 1'b0;
    for (int entry = 0; entry < HELD_WRITES; entry++) begin
      if (held_valid_q[entry] && held_line_q[entry] == ar_line) begin
        ar_line_held = 1'b1;
      end
    end
  end

  ar_behind_held_writes :
  assert property (@(posedge clk) disable iff (!rst_n) ar_first |-> !ar_line_held)
  else $error("axi: read of line %0h offered while a write to it taken earlier has no B", ar_line);

  held_writes_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) !held_overflow_q && !held_b_unmatched_q)
  else
    $error("axi: held writes overflow %0b, B unmatched %0b", held_overflow_q, held_b_unmatched_q);

  // Tracker side, one read and one write at a time per owner
  logic [OWNER_IDS-1:0] rd_pending_q;
  logic [OWNER_IDS-1:0] wr_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pending_q <= '0;
      wr_pending_q <= '0;
    end else begin
      if (axi_trk_rd_done_valid) begin
        rd_pending_q[axi_trk_rd_done_owner] <= 1'b0;
      end
      if (trk_axi_rd_valid && axi_trk_rd_ready) begin
        rd_pending_q[trk_axi_rd.owner] <= 1'b1;
      end
      if (axi_trk_wr_taken_valid) begin
        wr_pending_q[axi_trk_wr_taken_owner] <= 1'b0;
      end
      if (trk_axi_wr_valid && axi_trk_wr_ready) begin
        wr_pending_q[trk_axi_wr.owner] <= 1'b1;
      end
    end
  end

  rd_request_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_axi_rd_valid && axi_trk_rd_ready |-> !rd_pending_q[trk_axi_rd.owner])
  else $error("axi: second read for owner %0d", trk_axi_rd.owner);

  wr_request_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk_axi_wr_valid && axi_trk_wr_ready |-> !wr_pending_q[trk_axi_wr.owner])
  else $error("axi: second write for owner %0d", trk_axi_wr.owner);

  rd_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_trk_rd_done_valid |-> rd_pending_q[axi_trk_rd_done_owner])
  else $error("axi: read done for owner %0d without a read", axi_trk_rd_done_owner);

  wr_taken_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_trk_wr_taken_valid |-> wr_pending_q[axi_trk_wr_taken_owner])
  else $error("axi: write taken for owner %0d without a write", axi_trk_wr_taken_owner);

  rbeat_owner_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_lb_rbeat_valid |-> rd_pending_q[axi_lb_rbeat.owner])
  else $error("axi: R beat for owner %0d without a read", axi_lb_rbeat.owner);

  wread_owner_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_lb_wread_valid |-> wr_pending_q[axi_lb_wread.owner])
  else $error("axi: W read for owner %0d without a write", axi_lb_wread.owner);

  // Error events, one per failed read and one per failed write
  int read_events_owed_q;
  int write_events_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_events_owed_q  <= 0;
      write_events_owed_q <= 0;
    end else begin
      read_events_owed_q <= read_events_owed_q +
          int'(axi_trk_rd_done_valid && axi_trk_rd_done_error) -
          int'(axi_ras_evt_valid && axi_ras_evt.kind == EVT_AXI_READ_ERROR);
      write_events_owed_q <= write_events_owed_q + int'(b_fire && m_axi_bresp[1]) -
          int'(axi_ras_evt_valid && axi_ras_evt.kind == EVT_AXI_WRITE_ERROR);
    end
  end

  owner_t read_event_owner_q;
  line_t  write_event_line_q;

  always_ff @(posedge clk) begin
    if (axi_trk_rd_done_valid && axi_trk_rd_done_error) begin
      read_event_owner_q <= axi_trk_rd_done_owner;
    end
    if (b_fire && m_axi_bresp[1]) begin
      write_event_line_q <= write_line_q[m_axi_bid];
    end
  end

  event_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_ras_evt_valid |-> axi_ras_evt.kind inside {EVT_AXI_READ_ERROR, EVT_AXI_WRITE_ERROR} &&
                          axi_ras_evt.detail[1] && axi_ras_evt.agent == '0 &&
                          axi_ras_evt.set == '0 && axi_ras_evt.way == '0 &&
                          axi_ras_evt.syndrome == '0)
  else $error("axi: event kind %0d detail %0b", axi_ras_evt.kind, axi_ras_evt.detail);

  read_event_names_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_ras_evt_valid && axi_ras_evt.kind == EVT_AXI_READ_ERROR |->
      axi_ras_evt.owner == read_event_owner_q)
  else $error("axi: read error event for owner %0d", axi_ras_evt.owner);

  write_event_names_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_ras_evt_valid && axi_ras_evt.kind == EVT_AXI_WRITE_ERROR |->
      axi_ras_evt.line == write_event_line_q)
  else $error("axi: write error event for line %0h", axi_ras_evt.line);

  events_match_errors :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_events_owed_q >= 0 && read_events_owed_q <= 1 &&
    write_events_owed_q >= 0 && write_events_owed_q <= 1)
  else $error("axi: events owed read %0d write %0d", read_events_owed_q, write_events_owed_q);

endmodule
