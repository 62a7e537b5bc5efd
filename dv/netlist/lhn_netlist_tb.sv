// Top-level test of the layout build's netlist (or its RTL) in four-state simulation.
// The bench drives every input from its own queues just after the clock edge and
// samples every output just before the next one, so gate outputs that change at the
// edge never race with it. +part=reset runs reset and the directory initialization,
// +part=traffic runs them and then the directed traffic, each ending in one PASS or
// FAIL line.
`timescale 1ns / 1ps

module lhn_netlist_tb;
  import lhn_netlist_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int WAIT_LIMIT = 400;
  localparam longint INIT_LIMIT = SETS / 4 + 32;
  localparam longint RUN_LIMIT = 20000;
  localparam int ERRORS_SHOWN = 40;

  // register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_GEOMETRY = 12'h004;
  localparam logic [11:0] REG_SNOOP_TIMEOUT = 12'h014;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_COUNTER_BASE = 12'h100;
  localparam int COUNTERS = 28;
  localparam logic [31:0] ID_VALUE = {8'd1, 8'(TRACKERS), 16'(AGENTS)};
  localparam logic [31:0] GEOMETRY_VALUE = {8'd0, 8'(WAYS), 16'(SETS)};

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // ports of the home
  logic req_valid = 1'b0;
  logic req_ready;
  req_msg_t req_msg = '0;
  logic srsp_valid = 1'b0;
  logic srsp_ready;
  srsp_msg_t srsp_msg = '0;
  logic din_valid = 1'b0;
  logic din_ready;
  din_msg_t din_msg = '0;
  logic rsp_valid;
  rsp_msg_t rsp_msg;
  logic rsp_credit_return = 1'b0;
  logic snp_valid;
  snp_msg_t snp_msg;
  logic snp_credit_return = 1'b0;
  logic dout_valid;
  dout_msg_t dout_msg;
  logic dout_credit_return = 1'b0;

  logic [5:0] m_axi_awid;
  logic [47:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [255:0] m_axi_wdata;
  logic [31:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wuser;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [5:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [5:0] m_axi_arid;
  logic [47:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [5:0] m_axi_rid;
  logic [255:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_ruser;
  logic m_axi_rvalid;
  logic m_axi_rready;

  logic [11:0] apb_paddr = '0;
  logic apb_psel = 1'b0;
  logic apb_penable = 1'b0;
  logic apb_pwrite = 1'b0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0] apb_pstrb = 4'hF;
  logic [2:0] apb_pprot = '0;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  logic irq;

  lhn_top u_home (
      .clk               (clk),
      .rst_n             (rst_n),
      .req_valid         (req_valid),
      .req_ready         (req_ready),
      .req_msg           (req_msg),
      .srsp_valid        (srsp_valid),
      .srsp_ready        (srsp_ready),
      .srsp_msg          (srsp_msg),
      .din_valid         (din_valid),
      .din_ready         (din_ready),
      .din_msg           (din_msg),
      .rsp_valid         (rsp_valid),
      .rsp_msg           (rsp_msg),
      .rsp_credit_return (rsp_credit_return),
      .snp_valid         (snp_valid),
      .snp_msg           (snp_msg),
      .snp_credit_return (snp_credit_return),
      .dout_valid        (dout_valid),
      .dout_msg          (dout_msg),
      .dout_credit_return(dout_credit_return),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wuser       (m_axi_wuser),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_ruser       (m_axi_ruser),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .apb_paddr         (apb_paddr),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq)
  );

  lhn_netlist_memory #(
      .HALF_PERIOD(HALF_PERIOD)
  ) u_memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wuser  (m_axi_wuser),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .ruser  (m_axi_ruser),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready)
  );

  always #(HALF_PERIOD) clk = ~clk;

  // Bench state
  typedef struct {
    logic        write;
    logic [11:0] addr;
    logic [31:0] wdata;
    logic [31:0] rdata;
    logic        slverr;
  } apb_op_t;

  typedef struct {
    agent_t     dest;
    txn_t       txn;
    owner_t     home_id;
    logic [1:0] grant;
    logic [1:0] poison;
    line_data_t data;
  } line_seen_t;

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  int errors = 0;
  longint cycle = 0;
  event sampled;

  // reset and initialization
  bit reset_released = 1'b0;
  longint first_cycle = -1;
  bit checking = 1'b0;
  bit init_done = 1'b0;

  // queues toward the home
  req_msg_t requests[$];
  srsp_msg_t answers[$];
  din_msg_t beats[$];
  apb_op_t apb_ops[$];
  bit request_taken = 1'b0;
  bit answer_taken = 1'b0;
  bit beat_taken = 1'b0;
  bit apb_done = 1'b0;
  apb_state_e apb_state = APB_IDLE;

  // messages from the home that no check has claimed yet
  rsp_t responses_seen[$];
  snp_t snoops_seen[$];
  line_seen_t lines_seen[$];
  bit dout_open = 1'b0;
  dout_t dout_first;

  // credits the home holds, as the bench counts them
  int rsp_credits = 0;
  int snp_credits = 0;
  int dout_credits = 0;
  bit rsp_return = 1'b0;
  bit snp_return = 1'b0;
  bit dout_return = 1'b0;

  function automatic void fail(string text);
    errors++;
    if (errors <= ERRORS_SHOWN) begin
      $display("[cycle %0d] ERROR %s", cycle, text);
    end else if (errors == ERRORS_SHOWN + 1) begin
      $display("[cycle %0d] further errors are counted only", cycle);
    end
  endfunction

  function automatic string control_unknown();
    string names;
    names = "";
    if ($isunknown(req_ready)) names = {names, " req_ready"};
    if ($isunknown(srsp_ready)) names = {names, " srsp_ready"};
    if ($isunknown(din_ready)) names = {names, " din_ready"};
    if ($isunknown(rsp_valid)) names = {names, " rsp_valid"};
    if ($isunknown(snp_valid)) names = {names, " snp_valid"};
    if ($isunknown(dout_valid)) names = {names, " dout_valid"};
    if ($isunknown(m_axi_awvalid)) names = {names, " m_axi_awvalid"};
    if ($isunknown(m_axi_wvalid)) names = {names, " m_axi_wvalid"};
    if ($isunknown(m_axi_bready)) names = {names, " m_axi_bready"};
    if ($isunknown(m_axi_arvalid)) names = {names, " m_axi_arvalid"};
    if ($isunknown(m_axi_rready)) names = {names, " m_axi_rready"};
    if ($isunknown(apb_pready)) names = {names, " apb_pready"};
    if ($isunknown(apb_pslverr)) names = {names, " apb_pslverr"};
    if ($isunknown(irq)) names = {names, " irq"};
    return names;
  endfunction

  // The values that the Reset section gives for the first cycle out of reset
  function automatic void check_first_cycle();
    if (req_ready !== 1'b0 || srsp_ready !== 1'b0 || din_ready !== 1'b0) begin
      fail($sformatf(
           "first cycle after reset: readys %b, expected 000", {req_ready, srsp_ready, din_ready}));
    end
    if (rsp_valid !== 1'b0 || snp_valid !== 1'b0 || dout_valid !== 1'b0) begin
      fail($sformatf(
           "first cycle after reset: output valids %b%b%b, expected 000",
           rsp_valid,
           snp_valid,
           dout_valid
           ));
    end
    if (m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 || m_axi_arvalid !== 1'b0) begin
      fail($sformatf(
           "first cycle after reset: AXI valids aw %b w %b ar %b, expected 0",
           m_axi_awvalid,
           m_axi_wvalid,
           m_axi_arvalid
           ));
    end
    if (apb_pready !== 1'b1) begin
      fail($sformatf("first cycle after reset: PREADY %b, expected 1", apb_pready));
    end
    if (irq !== 1'b0) begin
      fail($sformatf("first cycle after reset: irq %b with IRQ_STATUS at reset", irq));
    end
  endfunction

  // Readys rise together once the initialization ends, and then stay up. No test
  // here is retried, so req_ready stays up as well.
  function automatic void check_readys();
    if (!init_done) begin
      if ({req_ready, srsp_ready, din_ready} === 3'b111) begin
        init_done = 1'b1;
        $display("[cycle %0d] readys up, %0d cycles after reset", cycle, cycle - first_cycle);
      end else if ({req_ready, srsp_ready, din_ready} !== 3'b000) begin
        fail($sformatf(
             "readys %b during the initialization, expected all three together",
             {
               req_ready, srsp_ready, din_ready
             }
             ));
      end else if (cycle - first_cycle > INIT_LIMIT) begin
        fail($sformatf("no readys %0d cycles after reset", cycle - first_cycle));
        init_done = 1'b1;
      end
    end else if ({req_ready, srsp_ready, din_ready} !== 3'b111) begin
      fail($sformatf(
           "readys %b after the initialization, expected 111", {req_ready, srsp_ready, din_ready}));
    end
  endfunction

  // Messages from the home: known fields, parity, credits
  function automatic void take_outputs();
    if (rsp_valid === 1'b1) begin
      if ($isunknown(rsp_msg)) fail($sformatf("response with unknown bits %b", rsp_msg));
      else if (!rsp_parity_ok(rsp_msg)) fail($sformatf("response parity, message %h", rsp_msg));
      if (rsp_credits < 1) fail("response sent without a credit");
      rsp_credits--;
      responses_seen.push_back(rsp_msg.rsp);
    end

    if (snp_valid === 1'b1) begin
      if ($isunknown(snp_msg)) fail($sformatf("snoop with unknown bits %b", snp_msg));
      else if (!snp_parity_ok(snp_msg)) fail($sformatf("snoop parity, message %h", snp_msg));
      if (snp_credits < 1) fail("snoop sent without a credit");
      snp_credits--;
      snoops_seen.push_back(snp_msg.snp);
    end

    // a line is two beats in consecutive cycles and starts with two credits
    if (dout_open) begin
      dout_t dout;
      dout = dout_msg.dout;
      dout_open = 1'b0;
      if (dout_valid !== 1'b1 || dout.beat !== 1'b1 || dout.dest !== dout_first.dest ||
          dout.txn !== dout_first.txn || dout.home_id !== dout_first.home_id ||
          dout.grant !== dout_first.grant) begin
        fail($sformatf(
             "data-out beat 1 for agent %0d txn 0x%h missing in the next cycle",
             dout_first.dest,
             dout_first.txn
             ));
      end else begin
        line_seen_t line;
        if ($isunknown(dout_msg)) fail("data-out beat 1 with unknown bits");
        else if (!dout_parity_ok(dout_msg)) fail("data-out beat 1 parity");
        if (dout_credits < 1) fail("data-out beat 1 sent without a credit");
        dout_credits--;
        line.dest = dout.dest;
        line.txn = dout.txn;
        line.home_id = dout.home_id;
        line.grant = dout.grant;
        line.poison = {dout.poison, dout_first.poison};
        line.data = {dout.data, dout_first.data};
        lines_seen.push_back(line);
      end
    end else if (dout_valid === 1'b1) begin
      dout_first = dout_msg.dout;
      if ($isunknown(dout_msg)) fail($sformatf("data-out beat with unknown bits %b", dout_msg));
      else if (!dout_parity_ok(dout_msg)) fail("data-out beat 0 parity");
      if (dout_first.beat !== 1'b0) fail("data-out line starts with beat 1");
      if (dout_credits < 2) fail("data-out line started with fewer than two credits");
      dout_credits--;
      dout_open = 1'b1;
    end

    // The credit returned in this cycle counts from the next one. Every message is
    // returned one cycle after it arrives.
    rsp_credits += rsp_return;
    snp_credits += snp_return;
    dout_credits += dout_return;
    rsp_return  = rsp_valid === 1'b1;
    snp_return  = snp_valid === 1'b1;
    dout_return = dout_valid === 1'b1;
  endfunction

  // APB transfer in its access phase
  function automatic void take_apb();
    if (apb_state != APB_ACCESS) return;
    if (apb_pready !== 1'b1) begin
      fail($sformatf("PREADY %b in the access phase of offset 0x%h", apb_pready, apb_paddr));
      return;
    end
    apb_done = 1'b1;
    if (apb_ops[0].write) begin
      if (apb_pslverr !== apb_ops[0].slverr) begin
        fail($sformatf(
             "write of 0x%h: PSLVERR %b, expected %b",
             apb_ops[0].addr,
             apb_pslverr,
             apb_ops[0].slverr
             ));
      end
    end else if (apb_prdata !== apb_ops[0].rdata || apb_pslverr !== apb_ops[0].slverr) begin
      fail($sformatf(
           "read of 0x%h: 0x%h PSLVERR %b, expected 0x%h PSLVERR %b",
           apb_ops[0].addr,
           apb_prdata,
           apb_pslverr,
           apb_ops[0].rdata,
           apb_ops[0].slverr
           ));
    end
  endfunction

  // Sample just before the edge
  always @(negedge clk) begin
    string unknown;
    #(HALF_PERIOD - 1);
    cycle++;
    if (cycle == first_cycle) begin
      checking = 1'b1;
      check_first_cycle();
      rsp_credits  = CREDITS;
      snp_credits  = CREDITS;
      dout_credits = CREDITS;
    end
    if (checking) begin
      unknown = control_unknown();
      if (unknown != "") fail({"unknown control output:", unknown});
      check_readys();
      if (irq !== 1'b0) fail("irq raised with no error in the test");
      take_outputs();
      take_apb();
    end
    request_taken = req_valid && req_ready === 1'b1;
    answer_taken = srsp_valid && srsp_ready === 1'b1;
    beat_taken = din_valid && din_ready === 1'b1;
    if (cycle > RUN_LIMIT) begin
      fail($sformatf("the run passed %0d cycles", RUN_LIMIT));
      finish();
    end
    ->sampled;
  end

  // Drive just after the edge
  always @(posedge clk) begin
    #1;
    if (reset_released) rst_n = 1'b1;

    if (request_taken) void'(requests.pop_front());
    request_taken = 1'b0;
    req_valid = requests.size() > 0;
    req_msg = requests.size() > 0 ? requests[0] : '0;

    if (answer_taken) void'(answers.pop_front());
    answer_taken = 1'b0;
    srsp_valid = answers.size() > 0;
    srsp_msg = answers.size() > 0 ? answers[0] : '0;

    if (beat_taken) void'(beats.pop_front());
    beat_taken = 1'b0;
    din_valid = beats.size() > 0;
    din_msg = beats.size() > 0 ? beats[0] : '0;

    rsp_credit_return = rsp_return;
    snp_credit_return = snp_return;
    dout_credit_return = dout_return;

    if (apb_done) begin
      void'(apb_ops.pop_front());
      apb_done  = 1'b0;
      apb_state = APB_IDLE;
    end
    case (apb_state)
      APB_SETUP: begin
        apb_penable = 1'b1;
        apb_state   = APB_ACCESS;
      end
      APB_ACCESS: ;
      default: begin
        apb_penable = 1'b0;
        apb_psel = apb_ops.size() > 0;
        if (apb_ops.size() > 0) begin
          apb_paddr  = apb_ops[0].addr;
          apb_pwrite = apb_ops[0].write;
          apb_pwdata = apb_ops[0].wdata;
          apb_state  = APB_SETUP;
        end
      end
    endcase
  end

  `include "lhn_netlist_steps.svh"

  initial begin
    string part;
    if (!$value$plusargs("part=%s", part)) part = "";
    if (part == "reset") begin
      reset_home(1'b1);
      apb_wait();
      expect_quiet("after the initialization", 20);
    end else if (part == "traffic") begin
      reset_home(1'b0);
      run_traffic();
    end else begin
      fail($sformatf("unknown part '%s', expected +part=reset or +part=traffic", part));
    end
    finish();
  end

endmodule
