// AXI4 memory port. Reads and writes run in separate halves that share only the
// per-line ordering check. A read goes to AR only when no write to its line is held
// or in flight, however late that write arrived, and writes to one line share an
// AWID. Every burst is one line of two 32-byte INCR beats.

module lhn_axi
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     trk_axi_rd_valid,
    output logic     axi_trk_rd_ready,
    input  axi_req_t trk_axi_rd,

    input  logic     trk_axi_wr_valid,
    output logic     axi_trk_wr_ready,
    input  axi_req_t trk_axi_wr,

    output logic   axi_trk_rd_done_valid,
    output owner_t axi_trk_rd_done_owner,
    output logic   axi_trk_rd_done_error,

    output logic   axi_trk_wr_taken_valid,
    output owner_t axi_trk_wr_taken_owner,

    output logic      axi_lb_rbeat_valid,
    input  logic      lb_axi_rbeat_ready,
    output lb_rbeat_t axi_lb_rbeat,
    input  logic      lb_axi_rlast_skid,
    input  logic      lb_axi_rlast_release,

    output logic      axi_lb_wread_valid,
    input  logic      lb_axi_wread_ready,
    output lb_wread_t axi_lb_wread,

    input logic      lb_axi_wdata_valid,
    input lb_wdata_t lb_axi_wdata,

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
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
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_ruser,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    output logic       axi_ras_evt_valid,
    output evt_t       axi_ras_evt,
    output evt_count_t axi_ras_evt_count
);

  localparam int WRITE_ID_W = $clog2(AXI_WRITES);
  localparam logic [7:0] BURST_LEN = 8'(BEATS - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic                   port_enable_q;

  line_t                  read_check_line;
  logic                   read_check_busy;
  logic                   read_check_hit;
  logic  [WRITE_ID_W-1:0] read_check_id;
  logic  [AXI_WRITES-1:0] write_id_busy;
  logic                   read_issue_valid;
  line_t                  read_issue_line;

  logic                   read_evt_valid;
  evt_t                   read_evt;
  logic                   read_evt_taken;
  logic                   write_evt_valid;
  evt_t                   write_evt;
  logic                   write_evt_taken;
  logic                   last_pick_write_q;

  // Every ready stays low until the first cycle after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_enable_q <= 1'b0;
    end else begin
      port_enable_q <= 1'b1;
    end
  end

  // Fixed burst fields
  assign m_axi_arlen   = BURST_LEN;
  assign m_axi_arsize  = BURST_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_awlen   = BURST_LEN;
  assign m_axi_awsize  = BURST_SIZE;
  assign m_axi_awburst = BURST_INCR;

  // Beats are counted per read ID. RLAST is left to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rlast;
  assign unused_rlast = m_axi_rlast;
  /* verilator lint_on UNUSEDSIGNAL */

  lhn_axi_read u_read (
      .clk                  (clk),
      .rst_n                (rst_n),
      .port_enable          (port_enable_q),
      .trk_axi_rd_valid     (trk_axi_rd_valid),
      .axi_trk_rd_ready     (axi_trk_rd_ready),
      .trk_axi_rd           (trk_axi_rd),
      .axi_trk_rd_done_valid(axi_trk_rd_done_valid),
      .axi_trk_rd_done_owner(axi_trk_rd_done_owner),
      .axi_trk_rd_done_error(axi_trk_rd_done_error),
      .axi_lb_rbeat_valid   (axi_lb_rbeat_valid),
      .lb_axi_rbeat_ready   (lb_axi_rbeat_ready),
      .axi_lb_rbeat         (axi_lb_rbeat),
      .lb_axi_rlast_skid    (lb_axi_rlast_skid),
      .lb_axi_rlast_release (lb_axi_rlast_release),
      .read_check_line      (read_check_line),
      .read_check_busy      (read_check_busy),
      .read_check_hit       (read_check_hit),
      .read_check_id        (read_check_id),
      .write_id_busy        (write_id_busy),
      .read_issue_valid     (read_issue_valid),
      .read_issue_line      (read_issue_line),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_ruser          (m_axi_ruser),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .evt_valid            (read_evt_valid),
      .evt                  (read_evt),
      .evt_taken            (read_evt_taken)
  );

  lhn_axi_write u_write (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_enable           (port_enable_q),
      .trk_axi_wr_valid      (trk_axi_wr_valid),
      .axi_trk_wr_ready      (axi_trk_wr_ready),
      .trk_axi_wr            (trk_axi_wr),
      .axi_trk_wr_taken_valid(axi_trk_wr_taken_valid),
      .axi_trk_wr_taken_owner(axi_trk_wr_taken_owner),
      .axi_lb_wread_valid    (axi_lb_wread_valid),
      .lb_axi_wread_ready    (lb_axi_wread_ready),
      .axi_lb_wread          (axi_lb_wread),
      .lb_axi_wdata_valid    (lb_axi_wdata_valid),
      .lb_axi_wdata          (lb_axi_wdata),
      .read_check_line       (read_check_line),
      .read_check_busy       (read_check_busy),
      .read_check_hit        (read_check_hit),
      .read_check_id         (read_check_id),
      .write_id_busy         (write_id_busy),
      .read_issue_valid      (read_issue_valid),
      .read_issue_line       (read_issue_line),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_wuser           (m_axi_wuser),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .evt_valid             (write_evt_valid),
      .evt                   (write_evt),
      .evt_taken             (write_evt_taken)
  );

  // Error events
  // Read and write errors can meet in one cycle. Each half holds its event and
  // stalls its own response channel until the event is taken here, and the two
  // take turns, so no event is lost.
  assign write_evt_taken = write_evt_valid && (!read_evt_valid || !last_pick_write_q);
  assign read_evt_taken  = read_evt_valid && !write_evt_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_ras_evt_valid <= 1'b0;
      last_pick_write_q <= 1'b0;
    end else begin
      axi_ras_evt_valid <= write_evt_taken || read_evt_taken;
      if (write_evt_taken || read_evt_taken) begin
        last_pick_write_q <= write_evt_taken;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_evt_taken || read_evt_taken) begin
      axi_ras_evt <= write_evt_taken ? write_evt : read_evt;
    end
  end

  // Events are taken one per cycle above, so the strobe is the record's own kind.
  assign axi_ras_evt_count = axi_ras_evt_valid ? evt_count_t'(1) << axi_ras_evt.kind : '0;

endmodule
