// Read side of the memory port. A read takes the lowest free read ID as its slot
// and joins a round-robin pick into a candidate register, where its line is checked
// against every write the port holds. A clear candidate moves on to AR, and a
// blocked one goes back to its slot to wait until the write ID of its line is idle.
// R beats find their slot by RID and go to the line buffers with the slot's owner,
// and the second beat frees the slot. The read-done pulse follows once the line
// buffers have written that beat, which is later when it waited in their skid.

module lhn_axi_read
  import lhn_pkg::*;
#(
    localparam int READ_ID_W  = $clog2(AXI_READS),
    localparam int WRITE_ID_W = $clog2(AXI_WRITES)
) (
    input logic clk,
    input logic rst_n,
    input logic port_enable,

    // tracker requests
    input  logic     trk_axi_rd_valid,
    output logic     axi_trk_rd_ready,
    input  axi_req_t trk_axi_rd,

    output logic   axi_trk_rd_done_valid,
    output owner_t axi_trk_rd_done_owner,
    output logic   axi_trk_rd_done_error,

    // beats to the line buffers
    output logic      axi_lb_rbeat_valid,
    input  logic      lb_axi_rbeat_ready,
    output lb_rbeat_t axi_lb_rbeat,
    input  logic      lb_axi_rlast_skid,
    input  logic      lb_axi_rlast_release,

    // ordering check against the write side
    output line_t                  read_check_line,
    input  logic                   read_check_busy,
    input  logic                   read_check_hit,
    input  logic  [WRITE_ID_W-1:0] read_check_id,
    input  logic  [AXI_WRITES-1:0] write_id_busy,
    output logic                   read_issue_valid,
    output line_t                  read_issue_line,

    // AXI read channels
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_ruser,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // read error event, held until taken
    output logic evt_valid,
    output evt_t evt,
    input  logic evt_taken
);

  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  typedef logic [READ_ID_W-1:0] read_id_t;
  typedef logic [WRITE_ID_W-1:0] write_id_t;

  // R beat with its slot looked up. Its resp field merges the errors seen so far.
  typedef struct packed {
    read_id_t   slot;
    owner_t     owner;
    logic       last;
    logic [1:0] resp;
    logic       user;
    beat_data_t data;
  } r_entry_t;

  // request queue
  logic                          request_valid;
  axi_req_t                      request;
  logic                          request_take;
  logic                          push_ready;

  // slots
  logic      [    AXI_READS-1:0] slot_busy_q;
  logic      [    AXI_READS-1:0] slot_issue_q;
  logic      [    AXI_READS-1:0] slot_wait_q;
  logic      [    AXI_READS-1:0] slot_beat_q;
  logic      [              1:0] slot_resp_q       [AXI_READS];
  owner_t                        slot_owner_q      [AXI_READS];
  line_t                         slot_line_q       [AXI_READS];
  write_id_t                     slot_wait_id_q    [AXI_READS];
  logic                          slot_free_found;
  logic      [    AXI_READS-1:0] slot_free_onehot;

  // pick and candidate
  logic      [    AXI_READS-1:0] ar_grant;
  read_id_t                      ar_grant_index;
  logic                          ar_grant_valid;
  line_t                         ar_grant_line;
  logic                          pick;
  logic                          candidate_valid_q;
  read_id_t                      candidate_slot_q;
  line_t                         candidate_line_q;
  logic                          candidate_free;
  logic                          candidate_leave;
  logic                          candidate_bounce;

  // AR
  logic                          ar_free;
  logic                          ar_load;
  logic                          ar_valid_q;
  read_id_t                      ar_id_q;
  line_t                         ar_line_q;

  // R
  read_id_t                      r_in_slot;
  logic                          r_in_known;
  logic                          r_in_fire;
  logic      [              1:0] r_in_resp;
  r_entry_t                      r_push_entry;
  logic                          r_push_ready;
  logic                          r_valid;
  r_entry_t                      r_entry;
  logic                          r_error;
  logic                          r_take;
  logic                          r_last_take;

  /* verilator lint_off UNUSEDSIGNAL */
  // Queue counts and the free-slot index are not needed here.
  logic      [QUEUE_COUNT_W-1:0] request_count;
  logic      [QUEUE_COUNT_W-1:0] r_count;
  read_id_t                      slot_free_index;
  /* verilator lint_on UNUSEDSIGNAL */

  // Request queue
  lhn_fifo #(
      .WIDTH($bits(axi_req_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_request_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(trk_axi_rd_valid && port_enable),
      .push_ready(push_ready),
      .push_data (trk_axi_rd),
      .pop_valid (request_valid),
      .pop_ready (request_take),
      .pop_data  (request),
      .count     (request_count)
  );

  assign axi_trk_rd_ready = port_enable && push_ready;

  // Slot allocation
  lhn_ffs #(
      .N(AXI_READS)
  ) u_free_ffs (
      .in    (~slot_busy_q),
      .found (slot_free_found),
      .onehot(slot_free_onehot),
      .index (slot_free_index)
  );

  assign request_take = request_valid && slot_free_found;

  // Pick into the candidate register
  lhn_rr_arb #(
      .N(AXI_READS)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (slot_issue_q & ~slot_wait_q),
      .advance    (pick),
      .grant      (ar_grant),
      .grant_index(ar_grant_index),
      .grant_valid(ar_grant_valid)
  );

  assign ar_free = !ar_valid_q || m_axi_arready;
  assign candidate_free = !candidate_valid_q || ar_free;
  assign pick = ar_grant_valid && candidate_free;

  // The line is picked with the one-hot grant, which keeps the index encoder off
  // this path.
  always_comb begin
    ar_grant_line = '0;
    for (int slot = 0; slot < AXI_READS; slot++) begin
      ar_grant_line |= ar_grant[slot] ? slot_line_q[slot] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid_q <= 1'b0;
    end else if (candidate_free) begin
      candidate_valid_q <= ar_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      candidate_slot_q <= ar_grant_index;
      candidate_line_q <= ar_grant_line;
    end
  end

  // Write check
  // The write side looks for the candidate's line in its ID table, its request
  // register and the write on offer from the trackers. A candidate leaves only
  // when AR has room, either into AR or back to its slot. Checking here rather than
  // when the read arrives also holds a read behind writes started after it.
  assign read_check_line  = candidate_line_q;
  assign candidate_leave  = candidate_valid_q && ar_free;
  assign candidate_bounce = candidate_leave && read_check_busy;
  assign ar_load          = candidate_leave && !read_check_busy;

  // AR issue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load || m_axi_arready) begin
      ar_valid_q <= ar_load;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_id_q   <= candidate_slot_q;
      ar_line_q <= candidate_line_q;
    end
  end

  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_arid = AXI_ID_W'(ar_id_q);
  assign m_axi_araddr = {ar_line_q, LINE_OFFSET_W'(0)};

  // The write side holds back a write of this line until AR has taken it.
  assign read_issue_valid = ar_valid_q;
  assign read_issue_line = ar_line_q;

  // R beats, looked up by RID on the way into the queue
  // A beat for a slot with no read issued is taken and dropped here, and flagged
  // by the bound checker. Beat number and error state move on at the push, so
  // the line buffers see queue storage only.
  assign r_in_slot = m_axi_rid[READ_ID_W-1:0];
  assign r_in_known = (m_axi_rid >> READ_ID_W) == '0 && slot_busy_q[r_in_slot] &&
      !slot_issue_q[r_in_slot];
  assign r_in_fire = m_axi_rvalid && m_axi_rready && r_in_known;

  // Error responses of both beats are merged, so DECERR wins over SLVERR.
  assign r_in_resp = slot_resp_q[r_in_slot] | (m_axi_rresp[1] ? m_axi_rresp : 2'b00);

  assign r_push_entry = '{
          slot: r_in_slot,
          owner: slot_owner_q[r_in_slot],
          last: slot_beat_q[r_in_slot],
          resp: r_in_resp,
          user: m_axi_ruser,
          data: m_axi_rdata
      };

  lhn_fifo #(
      .WIDTH($bits(r_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_r_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(m_axi_rvalid && port_enable && r_in_known),
      .push_ready(r_push_ready),
      .push_data (r_push_entry),
      .pop_valid (r_valid),
      .pop_ready (r_take),
      .pop_data  (r_entry),
      .count     (r_count)
  );

  assign m_axi_rready = port_enable && r_push_ready;

  // Beats to the line buffers
  // No beat is offered while a read error event waits, or while a failed read's last
  // beat waits in the line buffers' skid (late_error_q, which implies late_valid_q), to
  // avoid a second error overwriting it.
  logic late_valid_q;
  logic late_error_q;

  assign r_error = r_entry.resp[1];
  assign axi_lb_rbeat_valid = r_valid && !evt_valid && !late_error_q;
  assign axi_lb_rbeat = '{
          owner: r_entry.owner,
          beat: r_entry.last,
          poison: r_entry.user || r_error,
          data: r_entry.data
      };

  assign r_take = axi_lb_rbeat_valid && lb_axi_rbeat_ready;
  assign r_last_take = r_take && r_entry.last;

  // Slot state
  for (genvar slot = 0; slot < AXI_READS; slot++) begin : gen_slot
    logic slot_alloc;
    logic slot_picked;
    logic slot_bounced;
    logic slot_push;
    logic slot_done;
    logic slot_write_idle;

    assign slot_alloc = request_take && slot_free_onehot[slot];
    assign slot_picked = pick && ar_grant[slot];
    assign slot_bounced = candidate_bounce && (candidate_slot_q == read_id_t'(slot));
    assign slot_push = r_in_fire && (r_in_slot == read_id_t'(slot));
    assign slot_done = r_last_take && (r_entry.slot == read_id_t'(slot));
    assign slot_write_idle = slot_wait_q[slot] && !write_id_busy[slot_wait_id_q[slot]];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_busy_q[slot] <= 1'b0;
      end else if (slot_alloc || slot_done) begin
        slot_busy_q[slot] <= slot_alloc;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_issue_q[slot] <= 1'b0;
      end else if (slot_alloc || slot_picked || slot_bounced) begin
        slot_issue_q[slot] <= slot_alloc || slot_bounced;
      end
    end

    // A line has at most one busy write ID and every write of the line joins it,
    // so the line is clear of writes once that ID goes idle. The ID stays idle for
    // at least a cycle before a new line can take it, so the wait never misses it.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_wait_q[slot] <= 1'b0;
      end else if (slot_alloc || slot_bounced || slot_write_idle) begin
        slot_wait_q[slot] <= slot_bounced && read_check_hit;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_beat_q[slot] <= 1'b0;
        slot_resp_q[slot] <= 2'b00;
      end else if (slot_alloc) begin
        slot_beat_q[slot] <= 1'b0;
        slot_resp_q[slot] <= 2'b00;
      end else if (slot_push) begin
        slot_beat_q[slot] <= 1'b1;
        slot_resp_q[slot] <= r_in_resp;
      end
    end

    always_ff @(posedge clk) begin
      if (slot_alloc) begin
        slot_owner_q[slot] <= request.owner;
        slot_line_q[slot]  <= request.line;
      end
      if (slot_bounced) begin
        slot_wait_id_q[slot] <= read_check_id;
      end
    end
  end

  // Last beats held in the line buffers' skid
  // The slot is free already, so the done keeps its own copy of the owner, response
  // and line. The skid holds one last beat, and it is written in a cycle in which no
  // last beat goes straight to the RAM, so at most one done is formed per cycle.
  logic         r_last_direct;
  logic         done_fire;
  owner_t       done_owner;
  logic   [1:0] done_resp;
  line_t        done_line;
  owner_t       late_owner_q;
  logic   [1:0] late_resp_q;
  line_t        late_line_q;
  logic         late_load;

  assign r_last_direct = r_last_take && !lb_axi_rlast_skid;
  assign late_load     = r_last_take && lb_axi_rlast_skid;
  assign done_fire     = r_last_direct || (late_valid_q && lb_axi_rlast_release);
  assign done_owner    = r_last_direct ? r_entry.owner : late_owner_q;
  assign done_resp     = r_last_direct ? r_entry.resp : late_resp_q;
  assign done_line     = r_last_direct ? slot_line_q[r_entry.slot] : late_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_valid_q <= 1'b0;
      late_error_q <= 1'b0;
    end else if (late_load || lb_axi_rlast_release) begin
      late_valid_q <= late_load;
      late_error_q <= late_load && r_error;
    end
  end

  always_ff @(posedge clk) begin
    if (late_load) begin
      late_owner_q <= r_entry.owner;
      late_resp_q  <= r_entry.resp;
      late_line_q  <= slot_line_q[r_entry.slot];
    end
  end

  // Read done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_trk_rd_done_valid <= 1'b0;
    end else begin
      axi_trk_rd_done_valid <= done_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (done_fire) begin
      axi_trk_rd_done_owner <= done_owner;
      axi_trk_rd_done_error <= done_resp[1];
    end
  end

  // Read error event
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
    end else if (done_fire || evt_taken) begin
      evt_valid <= done_fire && done_resp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (done_fire) begin
      evt <= '{
          kind: EVT_AXI_READ_ERROR,
          agent: '0,
          owner: done_owner,
          set: '0,
          way: '0,
          syndrome: '0,
          detail: done_resp,
          line: done_line
      };
    end
  end

endmodule
