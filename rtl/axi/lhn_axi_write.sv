// Write side of the memory port. A write leaves its input register once it has
// an ID, queue space and two reserved W buffer beats, and a write to a line whose
// ID is still busy joins that ID so AXI keeps the two in order. Both beats are
// read from the line buffers into the W buffer, which reports the write as taken
// and feeds W in AW order. Reads ask here whether a write to their line is held
// or in flight.

module lhn_axi_write
  import lhn_pkg::*;
#(
    localparam int WRITE_ID_W    = $clog2(AXI_WRITES),
    localparam int WRITE_COUNT_W = $clog2(AXI_WRITES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic port_enable,

    // tracker requests
    input  logic     trk_axi_wr_valid,
    output logic     axi_trk_wr_ready,
    input  axi_req_t trk_axi_wr,

    output logic   axi_trk_wr_taken_valid,
    output owner_t axi_trk_wr_taken_owner,

    // line buffer reads
    output logic      axi_lb_wread_valid,
    input  logic      lb_axi_wread_ready,
    output lb_wread_t axi_lb_wread,
    input  logic      lb_axi_wdata_valid,
    input  lb_wdata_t lb_axi_wdata,

    // ordering check for the read side
    input  line_t                  read_check_line,
    output logic                   read_check_busy,
    output logic                   read_check_hit,
    output logic  [WRITE_ID_W-1:0] read_check_id,
    output logic  [AXI_WRITES-1:0] write_id_busy,
    input  logic                   read_issue_valid,
    input  line_t                  read_issue_line,

    // AXI write channels
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wuser,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    // write error event, held until taken
    output logic evt_valid,
    output evt_t evt,
    input  logic evt_taken
);

  // Eight beats cover the line buffer read latency plus a few cycles of W stall
  // at one beat per cycle.
  localparam int W_BUFFER_BEATS = 8;
  localparam int RESERVE_W = $clog2(W_BUFFER_BEATS + 1);
  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [WRITE_ID_W-1:0] write_id_t;
  typedef logic [WRITE_COUNT_W-1:0] write_count_t;

  typedef struct packed {
    write_id_t id;
    line_t     line;
  } aw_entry_t;

  typedef struct packed {
    beat_data_t data;
    beat_mask_t strb;
    logic       poison;
    logic       last;
  } w_entry_t;

  // request register
  logic                             request_valid_q;
  axi_req_t                         request_q;
  logic                             request_take;
  logic                             admit;

  // ID table
  write_count_t                     id_count_q        [AXI_WRITES];
  line_t                            id_line_q         [AXI_WRITES];
  logic         [   AXI_WRITES-1:0] id_busy;
  write_count_t                     outstanding_q;

  // admission
  logic         [   AXI_WRITES-1:0] admit_hit;
  logic                             admit_hit_found;
  write_id_t                        admit_hit_id;
  logic         [   AXI_WRITES-1:0] free_onehot;
  write_id_t                        free_id;
  write_id_t                        admit_id;
  logic                             admit_room;
  logic                             admit_behind_read;

  // read check
  logic         [   AXI_WRITES-1:0] check_hit;
  logic                             check_found;
  write_id_t                        check_id;
  logic                             check_request;
  logic                             check_offer;

  // B stage
  logic                             b_take;
  logic                             b_valid_q;
  logic         [     AXI_ID_W-1:0] b_id_q;
  logic         [              1:0] b_resp_q;
  logic                             b_known;
  logic                             b_error;
  write_id_t                        b_write_id;
  logic                             retire;

  // queues
  logic                             aw_push_ready;
  logic                             aw_pop_valid;
  aw_entry_t                        aw_pop_data;
  logic                             wread_push_ready;
  logic                             wread_pop_valid;
  owner_t                           wread_pop_owner;
  logic                             wread_beat_q;
  logic                             wread_fire;
  lb_wread_t                        tag_pop_data;
  w_entry_t                         w_push_entry;
  logic                             w_pop_valid;
  w_entry_t                         w_pop_data;
  logic                             w_fire;
  logic         [    RESERVE_W-1:0] reserved_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Queue space and free IDs follow from the outstanding and reservation
  // counts, and a line has at most one busy ID, so these go unread.
  logic         [   AXI_WRITES-1:0] admit_hit_onehot;
  logic         [   AXI_WRITES-1:0] check_onehot;
  logic                             free_found;
  logic         [QUEUE_COUNT_W-1:0] aw_count;
  logic         [QUEUE_COUNT_W-1:0] wread_count;
  logic         [    RESERVE_W-1:0] tag_count;
  logic         [    RESERVE_W-1:0] w_count;
  logic                             tag_push_ready;
  logic                             tag_pop_valid;
  logic                             w_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Request register
  assign axi_trk_wr_ready = port_enable && !request_valid_q;
  assign request_take     = trk_axi_wr_valid && axi_trk_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (request_take || admit) begin
      request_valid_q <= request_take;
    end
  end

  always_ff @(posedge clk) begin
    if (request_take) begin
      request_q <= trk_axi_wr;
    end
  end

  // ID table lookups
  for (genvar id = 0; id < AXI_WRITES; id++) begin : gen_id_compare
    assign id_busy[id]   = id_count_q[id] != '0;
    assign admit_hit[id] = id_busy[id] && (id_line_q[id] == request_q.line);
    assign check_hit[id] = id_busy[id] && (id_line_q[id] == read_check_line);
  end

  lhn_ffs #(
      .N(AXI_WRITES)
  ) u_admit_hit_ffs (
      .in    (admit_hit),
      .found (admit_hit_found),
      .onehot(admit_hit_onehot),
      .index (admit_hit_id)
  );

  lhn_ffs #(
      .N(AXI_WRITES)
  ) u_free_ffs (
      .in    (~id_busy),
      .found (free_found),
      .onehot(free_onehot),
      .index (free_id)
  );

  lhn_ffs #(
      .N(AXI_WRITES)
  ) u_check_ffs (
      .in    (check_hit),
      .found (check_found),
      .onehot(check_onehot),
      .index (check_id)
  );

  // Admission
  // With fewer than AXI_WRITES writes outstanding at least one ID has a zero
  // count, so free_found needs no separate test. A write waits while AR offers a
  // read of its line, because that read passed its check before the write came.
  assign admit_behind_read = read_issue_valid && (read_issue_line == request_q.line);
  assign admit_room = (outstanding_q != write_count_t'(AXI_WRITES)) && aw_push_ready &&
      wread_push_ready && (reserved_q <= RESERVE_W'(W_BUFFER_BEATS - BEATS)) &&
      !admit_behind_read;
  assign admit = request_valid_q && admit_room;
  assign admit_id = admit_hit_found ? admit_hit_id : free_id;

  // B stage
  assign m_axi_bready = port_enable && !evt_valid && !(b_valid_q && b_resp_q[1]);
  assign b_take = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_take;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take) begin
      b_id_q   <= m_axi_bid;
      b_resp_q <= m_axi_bresp;
    end
  end

  // A B for an ID with nothing outstanding is dropped here and flagged by the
  // bound checker.
  assign b_write_id = b_id_q[WRITE_ID_W-1:0];
  assign b_known = (b_id_q >> WRITE_ID_W) == '0 && id_busy[b_write_id];
  assign retire = b_valid_q && b_known;
  assign b_error = retire && b_resp_q[1];

  // Per-ID counts and lines
  for (genvar id = 0; id < AXI_WRITES; id++) begin : gen_id_table
    logic id_add;
    logic id_sub;

    assign id_add = admit && (admit_id == write_id_t'(id));
    assign id_sub = retire && (b_write_id == write_id_t'(id));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        id_count_q[id] <= '0;
      end else if (id_add != id_sub) begin
        id_count_q[id] <= id_add ? id_count_q[id] + write_count_t'(1) :
                                   id_count_q[id] - write_count_t'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (admit && !admit_hit_found && free_onehot[id]) begin
        id_line_q[id] <= request_q.line;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (admit != retire) begin
      outstanding_q <= admit ? outstanding_q + write_count_t'(1) :
                               outstanding_q - write_count_t'(1);
    end
  end

  // Read ordering check
  // A write in the request register or on offer has no ID yet, so the read is
  // only turned back and checks again later.
  assign check_request = request_valid_q && (request_q.line == read_check_line);
  assign check_offer = trk_axi_wr_valid && (trk_axi_wr.line == read_check_line);

  assign read_check_busy = check_found || check_request || check_offer;
  assign read_check_hit = check_found;
  assign read_check_id = check_id;
  assign write_id_busy = id_busy;

  // AW queue
  lhn_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(admit),
      .push_ready(aw_push_ready),
      .push_data (aw_entry_t'{id: admit_id, line: request_q.line}),
      .pop_valid (aw_pop_valid),
      .pop_ready (m_axi_awready),
      .pop_data  (aw_pop_data),
      .count     (aw_count)
  );

  assign m_axi_awvalid = aw_pop_valid;
  assign m_axi_awid    = AXI_ID_W'(aw_pop_data.id);
  assign m_axi_awaddr  = {aw_pop_data.line, LINE_OFFSET_W'(0)};

  // Line buffer reads, two beats per write
  lhn_fifo #(
      .WIDTH($bits(owner_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_wread_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(admit),
      .push_ready(wread_push_ready),
      .push_data (request_q.owner),
      .pop_valid (wread_pop_valid),
      .pop_ready (lb_axi_wread_ready && wread_beat_q),
      .pop_data  (wread_pop_owner),
      .count     (wread_count)
  );

  assign axi_lb_wread_valid = wread_pop_valid;
  assign axi_lb_wread       = '{owner: wread_pop_owner, beat: wread_beat_q};
  assign wread_fire         = axi_lb_wread_valid && lb_axi_wread_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wread_beat_q <= 1'b0;
    end else if (wread_fire) begin
      wread_beat_q <= !wread_beat_q;
    end
  end

  // Data returns in request order, so a tag queue names each returning beat.
  lhn_fifo #(
      .WIDTH($bits(lb_wread_t)),
      .DEPTH(W_BUFFER_BEATS)
  ) u_tag_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wread_fire),
      .push_ready(tag_push_ready),
      .push_data (axi_lb_wread),
      .pop_valid (tag_pop_valid),
      .pop_ready (lb_axi_wdata_valid),
      .pop_data  (tag_pop_data),
      .count     (tag_count)
  );

  // W buffer
  assign w_push_entry = '{
          data: lb_axi_wdata.data,
          strb: lb_axi_wdata.strb,
          poison: lb_axi_wdata.poison,
          last: tag_pop_data.beat
      };

  lhn_fifo #(
      .WIDTH($bits(w_entry_t)),
      .DEPTH(W_BUFFER_BEATS)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(lb_axi_wdata_valid),
      .push_ready(w_push_ready),
      .push_data (w_push_entry),
      .pop_valid (w_pop_valid),
      .pop_ready (m_axi_wready),
      .pop_data  (w_pop_data),
      .count     (w_count)
  );

  assign m_axi_wvalid = w_pop_valid;
  assign m_axi_wdata  = w_pop_data.data;
  assign m_axi_wstrb  = w_pop_data.strb;
  assign m_axi_wuser  = w_pop_data.poison;
  assign m_axi_wlast  = w_pop_data.last;
  assign w_fire       = m_axi_wvalid && m_axi_wready;

  // W buffer reservation, two beats at admission, one freed per W beat sent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (admit || w_fire) begin
      reserved_q <= reserved_q + (admit ? RESERVE_W'(BEATS) : '0) - RESERVE_W'(w_fire);
    end
  end

  // Write taken, both beats in the W buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_trk_wr_taken_valid <= 1'b0;
    end else begin
      axi_trk_wr_taken_valid <= lb_axi_wdata_valid && tag_pop_data.beat;
    end
  end

  always_ff @(posedge clk) begin
    if (lb_axi_wdata_valid && tag_pop_data.beat) begin
      axi_trk_wr_taken_owner <= tag_pop_data.owner;
    end
  end

  // Write error event
  // bready is held low while an event waits or is about to be raised, to avoid a
  // second error B overwriting it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
    end else if (b_error || evt_taken) begin
      evt_valid <= b_error;
    end
  end

  always_ff @(posedge clk) begin
    if (b_error) begin
      evt <= '{
          kind: EVT_AXI_WRITE_ERROR,
          agent: '0,
          owner: '0,
          set: '0,
          way: '0,
          syndrome: '0,
          detail: b_resp_q,
          line: id_line_q[b_write_id]
      };
    end
  end

endmodule
