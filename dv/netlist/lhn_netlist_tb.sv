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

  // Agents
  task automatic tick(int count = 1);
    repeat (count) @(sampled);
  endtask

  function automatic void request(logic [3:0] op, agent_t src, txn_t txn, addr_t addr);
    req_t req;
    req = '0;
    req.op = op;
    req.src = src;
    req.txn = txn;
    req.addr = addr;
    requests.push_back(make_req(req));
  endfunction

  function automatic void atomic(agent_t src, txn_t txn, addr_t addr, logic [3:0] amo_op,
                                 logic size64, logic posted, logic [63:0] operand);
    req_t req;
    req = '0;
    req.op = OP_ATOMIC;
    req.src = src;
    req.txn = txn;
    req.addr = addr;
    req.amo_op = amo_op;
    req.amo_size64 = size64;
    req.amo_posted = posted;
    req.amo_operand = {64'd0, operand};
    requests.push_back(make_req(req));
  endfunction

  function automatic void answer(logic [1:0] op, agent_t src, owner_t owner);
    srsp_t srsp;
    srsp.op = op;
    srsp.src = src;
    srsp.owner = owner;
    srsp.attempt = 2'd0;
    answers.push_back(make_srsp(srsp));
  endfunction

  function automatic void send_line(logic [1:0] kind, agent_t src, owner_t owner, line_data_t data,
                                    line_mask_t mask);
    for (int beat = 0; beat < 2; beat++) begin
      din_t din;
      din.kind = kind;
      din.src = src;
      din.owner = owner;
      din.attempt = 2'd0;
      din.beat = 1'(beat);
      din.poison = 1'b0;
      din.mask = mask[BEAT_BYTES*beat+:BEAT_BYTES];
      din.data = data[BEAT_W*beat+:BEAT_W];
      beats.push_back(make_din(din));
    end
  endfunction

  // Checks of messages from the home, each waiting for its message
  task automatic expect_response(string what, logic [2:0] op, agent_t dest, txn_t txn,
                                 logic [63:0] result, output owner_t home_id);
    int found;
    home_id = '0;
    for (int waited = 0; waited < WAIT_LIMIT; waited++) begin
      found = -1;
      foreach (responses_seen[index]) begin
        if (found < 0 && responses_seen[index].dest == dest &&
            responses_seen[index].txn == txn) begin
          found = index;
        end
      end
      if (found >= 0) begin
        rsp_t rsp;
        rsp = responses_seen[found];
        responses_seen.delete(found);
        home_id = rsp.home_id;
        if (rsp.op !== op || rsp.status !== STATUS_OK || rsp.result !== result) begin
          fail($sformatf(
               "%s: response op %0d status %0d result 0x%h, expected op %0d status 0 result 0x%h",
               what,
               rsp.op,
               rsp.status,
               rsp.result,
               op,
               result
               ));
        end
        if (op == RSP_COMP && rsp.grant !== GRANT_NONE) begin
          fail($sformatf("%s: Comp grants %0d, expected none", what, rsp.grant));
        end
        if (!is_tracker(rsp.home_id)) begin
          fail($sformatf("%s: home ID %0d is not a tracker", what, rsp.home_id));
        end
        $display("[cycle %0d] %s: response op %0d home %0d", cycle, what, rsp.op, rsp.home_id);
        return;
      end
      tick();
    end
    fail($sformatf("%s: no response to agent %0d txn 0x%h", what, dest, txn));
  endtask

  task automatic expect_snoop(string what, logic [1:0] op, agent_t dest, line_t line,
                              agent_t fwd_agent, txn_t fwd_txn, output owner_t owner);
    int found;
    owner = '0;
    for (int waited = 0; waited < WAIT_LIMIT; waited++) begin
      found = -1;
      foreach (snoops_seen[index]) begin
        if (found < 0 && snoops_seen[index].dest == dest && snoops_seen[index].line == line) begin
          found = index;
        end
      end
      if (found >= 0) begin
        snp_t snp;
        snp = snoops_seen[found];
        snoops_seen.delete(found);
        owner = snp.owner;
        if (snp.op !== op || snp.attempt !== 2'd0) begin
          fail($sformatf(
               "%s: snoop op %0d attempt %0d, expected op %0d attempt 0",
               what,
               snp.op,
               snp.attempt,
               op
               ));
        end
        if (!is_tracker(snp.owner)) begin
          fail($sformatf("%s: snoop owner %0d is not a tracker", what, snp.owner));
        end
        if ((op == SNP_FORWARD_SHARED || op == SNP_FORWARD_UNIQUE) &&
            (snp.fwd_agent !== fwd_agent || snp.fwd_txn !== fwd_txn)) begin
          fail($sformatf(
               "%s: forward for agent %0d txn 0x%h, expected agent %0d txn 0x%h",
               what,
               snp.fwd_agent,
               snp.fwd_txn,
               fwd_agent,
               fwd_txn
               ));
        end
        $display("[cycle %0d] %s: snoop op %0d owner %0d", cycle, what, snp.op, snp.owner);
        return;
      end
      tick();
    end
    fail($sformatf("%s: no snoop to agent %0d for line 0x%h", what, dest, line));
  endtask

  // Data that needs a CompAck may carry a line block's home ID.
  task automatic expect_line(string what, agent_t dest, txn_t txn, logic [1:0] grant,
                             line_data_t data, bit compack, output owner_t home_id);
    int found;
    home_id = '0;
    for (int waited = 0; waited < WAIT_LIMIT; waited++) begin
      found = -1;
      foreach (lines_seen[index]) begin
        if (found < 0 && lines_seen[index].dest == dest && lines_seen[index].txn == txn) begin
          found = index;
        end
      end
      if (found >= 0) begin
        line_seen_t line;
        line = lines_seen[found];
        lines_seen.delete(found);
        home_id = line.home_id;
        if (line.grant !== grant || line.poison !== 2'b00) begin
          fail($sformatf(
               "%s: data grant %0d poison %b, expected grant %0d poison 00",
               what,
               line.grant,
               line.poison,
               grant
               ));
        end
        if (line.data !== data) begin
          fail($sformatf("%s: data\n  seen     %h\n  expected %h", what, line.data, data));
        end
        if (compack ? !is_tracker_or_block(line.home_id) : !is_tracker(line.home_id)) begin
          fail($sformatf("%s: data carries home ID %0d", what, line.home_id));
        end
        $display("[cycle %0d] %s: data grant %0d home %0d", cycle, what, line.grant, line.home_id);
        return;
      end
      tick();
    end
    fail($sformatf("%s: no data to agent %0d txn 0x%h", what, dest, txn));
  endtask

  // Nothing else may arrive.
  task automatic expect_quiet(string what, int count);
    tick(count);
    foreach (responses_seen[index]) begin
      fail($sformatf(
           "%s: unexpected response op %0d to agent %0d txn 0x%h",
           what,
           responses_seen[index].op,
           responses_seen[index].dest,
           responses_seen[index].txn
           ));
    end
    foreach (snoops_seen[index]) begin
      fail($sformatf(
           "%s: unexpected snoop op %0d to agent %0d line 0x%h",
           what,
           snoops_seen[index].op,
           snoops_seen[index].dest,
           snoops_seen[index].line
           ));
    end
    foreach (lines_seen[index]) begin
      fail($sformatf(
           "%s: unexpected data to agent %0d txn 0x%h",
           what,
           lines_seen[index].dest,
           lines_seen[index].txn
           ));
    end
    responses_seen.delete();
    snoops_seen.delete();
    lines_seen.delete();
  endtask

  task automatic expect_memory(line_t line, int reads, int writes);
    int seen_reads;
    int seen_writes;
    seen_reads  = u_memory.read_count.exists(line) ? u_memory.read_count[line] : 0;
    seen_writes = u_memory.write_count.exists(line) ? u_memory.write_count[line] : 0;
    if (seen_reads != reads || seen_writes != writes) begin
      fail($sformatf(
           "line 0x%h: %0d memory reads and %0d writes, expected %0d and %0d",
           line,
           seen_reads,
           seen_writes,
           reads,
           writes
           ));
    end
  endtask

  // Registers
  function automatic void apb_read(logic [11:0] addr, logic [31:0] expected, logic slverr = 1'b0);
    apb_op_t op;
    op.write  = 1'b0;
    op.addr   = addr;
    op.wdata  = '0;
    op.rdata  = expected;
    op.slverr = slverr;
    apb_ops.push_back(op);
  endfunction

  function automatic void apb_write(logic [11:0] addr, logic [31:0] data);
    apb_op_t op;
    op.write  = 1'b1;
    op.addr   = addr;
    op.wdata  = data;
    op.rdata  = '0;
    op.slverr = 1'b0;
    apb_ops.push_back(op);
  endfunction

  task automatic apb_wait();
    for (int waited = 0; waited < WAIT_LIMIT && apb_ops.size() > 0; waited++) tick();
    if (apb_ops.size() > 0) fail("register transfers did not finish");
  endtask

  // every register at its reset value, and one unmapped offset
  function automatic void read_reset_values();
    apb_read(REG_ID, ID_VALUE);
    apb_read(REG_GEOMETRY, GEOMETRY_VALUE);
    apb_read(12'h008, 32'h0, 1'b1);
    apb_read(12'h010, 32'h0);
    apb_read(REG_SNOOP_TIMEOUT, 32'h400);
    apb_read(12'h018, 32'h1000);
    apb_read(12'h01C, 32'hFFFF);
    apb_read(REG_IRQ_STATUS, 32'h0);
    apb_read(12'h024, 32'h7C2A);
    for (int offset = 'h060; offset <= 'h07C; offset += 4) apb_read(12'(offset), 32'h0);
    for (int offset = 'h080; offset <= 'h08C; offset += 4) apb_read(12'(offset), 32'h0);
    for (int offset = 'h0A0; offset <= 'h0BC; offset += 4) apb_read(12'(offset), 32'h0);
    apb_read(12'h0C0, 32'h0);
    apb_read(12'h0C4, 32'h0);
    for (int index = 0; index < COUNTERS; index++) begin
      apb_read(REG_COUNTER_BASE + 12'(4 * index), 32'h0);
    end
  endfunction

  // Reset from X, with the register reads starting in the first cycle out of reset
  task automatic reset_home(bit read_registers);
    tick(8);
    reset_released = 1'b1;
    first_cycle = cycle + 3;
    tick(2);
    if (read_registers) read_reset_values();
    tick();
    for (int waited = 0; waited <= INIT_LIMIT + 1 && !init_done; waited++) tick();
    if (!init_done) fail("the initialization did not end");
  endtask

  task automatic finish();
    string part;
    if (!$value$plusargs("part=%s", part)) part = "unnamed";
    errors += u_memory.errors;
    if (errors == 0) begin
      $display("netlist-sim %s: PASS (%0d cycles)", part, cycle);
      $finish;
    end else begin
      $display("netlist-sim %s: FAIL (%0d errors, %0d cycles)", part, errors, cycle);
      $fatal(1, "netlist-sim %s failed", part);
    end
  endtask

  // Directed traffic
  localparam agent_t AGENT_A = 6'd3;
  localparam agent_t AGENT_B = 6'd7;
  localparam agent_t AGENT_C = 6'd12;
  localparam agent_t AGENT_D = 6'd20;
  localparam agent_t AGENT_N = 6'd33;

  // one line per directory set, with different tags
  localparam addr_t ADDR_1 = 48'h0000_5A10_0400;
  localparam addr_t ADDR_2 = 48'h0001_2340_0800;
  localparam addr_t ADDR_3 = 48'h0000_0077_0C40;
  localparam addr_t ADDR_4 = 48'h7FFF_0000_1000;
  localparam addr_t ADDR_5 = 48'h0000_0ABC_1440;

  task automatic run_traffic();
    owner_t home_id;
    owner_t owner;
    line_t line_1, line_2, line_3, line_4, line_5;
    line_data_t line_data_1, line_data_2, line_data_3, line_data_4, line_data_5;
    line_data_t update;
    line_mask_t mask;
    logic [63:0] word;

    line_1 = addr_line(ADDR_1);
    line_2 = addr_line(ADDR_2);
    line_3 = addr_line(ADDR_3);
    line_4 = addr_line(ADDR_4);
    line_5 = addr_line(ADDR_5);
    line_data_1 = line_pattern(line_1);
    line_data_2 = line_pattern(line_2);
    line_data_3 = line_pattern(line_3);
    line_data_4 = line_pattern(line_4);
    line_data_5 = line_pattern(line_5);

    // ReadShared on I: memory data, E
    request(OP_READ_SHARED, AGENT_A, 8'h01, ADDR_1);
    expect_line("ReadShared on I", AGENT_A, 8'h01, GRANT_EXCLUSIVE, line_data_1, 1'b1, home_id);
    answer(SRSP_COMP_ACK, AGENT_A, home_id);
    expect_quiet("ReadShared on I", 20);

    // ReadShared on O: forward-shared to the dirty owner, its copy written home
    update = '0;
    update[128+:64] = 64'h1111_2222_3333_4444;
    update[384+:64] = 64'h5555_6666_7777_8888;
    mask = word_mask(2) | word_mask(6);
    line_data_1 = merge_bytes(line_data_1, update, mask);
    request(OP_READ_SHARED, AGENT_B, 8'h02, ADDR_1);
    expect_snoop("ReadShared on O", SNP_FORWARD_SHARED, AGENT_A, line_1, AGENT_B, 8'h02, owner);
    send_line(DIN_SNOOP_FORWARD, AGENT_A, owner, line_data_1, mask);
    answer(SRSP_COMP_ACK, AGENT_B, owner);
    expect_quiet("ReadShared on O", 40);

    // ReadShared on S: memory data with the forwarded bytes, S
    request(OP_READ_SHARED, AGENT_C, 8'h03, ADDR_1);
    expect_line("ReadShared on S", AGENT_C, 8'h03, GRANT_SHARED, line_data_1, 1'b1, home_id);
    answer(SRSP_COMP_ACK, AGENT_C, home_id);
    expect_quiet("ReadShared on S", 20);

    // WriteNoSnp on I: DBID, data, Comp
    update = '0;
    update[0+:64] = 64'h0123_4567_89AB_CDEF;
    for (int index = 0; index < 8; index++) update[256+32*index+:32] = 32'hC0DE_0000 + index;
    mask = {32'hFFFF_FFFF, 32'h0000_00FF};
    line_data_2 = merge_bytes(line_data_2, update, mask);
    request(OP_WRITE_NOSNP, AGENT_N, 8'h04, ADDR_2);
    expect_response("WriteNoSnp DBID", RSP_DBID, AGENT_N, 8'h04, 64'd0, home_id);
    send_line(DIN_WRITE, AGENT_N, home_id, update, mask);
    begin
      owner_t comp_home_id;
      expect_response("WriteNoSnp Comp", RSP_COMP, AGENT_N, 8'h04, 64'd0, comp_home_id);
      if (comp_home_id != home_id) begin
        fail($sformatf("WriteNoSnp: Comp from home ID %0d, DBID from %0d", comp_home_id, home_id));
      end
    end
    expect_quiet("WriteNoSnp on I", 20);

    // ReadUnique on I, then a WriteBackFull of the whole line and a read behind it
    request(OP_READ_UNIQUE, AGENT_A, 8'h05, ADDR_3);
    expect_line("ReadUnique on I", AGENT_A, 8'h05, GRANT_EXCLUSIVE, line_data_3, 1'b1, home_id);
    answer(SRSP_COMP_ACK, AGENT_A, home_id);
    expect_quiet("ReadUnique on I", 20);
    for (int index = 0; index < 16; index++) line_data_3[32*index+:32] = 32'hB00C_0000 + index;
    request(OP_WRITEBACK_FULL, AGENT_A, 8'h06, ADDR_3);
    expect_response("WriteBackFull", RSP_COMP_DBID, AGENT_A, 8'h06, 64'd0, home_id);
    send_line(DIN_WRITE, AGENT_A, home_id, line_data_3, '1);
    request(OP_READ_SHARED, AGENT_D, 8'h07, ADDR_3);
    expect_line("ReadShared after WriteBackFull", AGENT_D, 8'h07, GRANT_EXCLUSIVE, line_data_3,
                1'b1, home_id);
    answer(SRSP_COMP_ACK, AGENT_D, home_id);
    expect_quiet("WriteBackFull", 20);

    // ReadNoSnp on O: recall, dirty bytes merged over memory and written home
    request(OP_READ_UNIQUE, AGENT_B, 8'h08, ADDR_4);
    expect_line("ReadUnique on I", AGENT_B, 8'h08, GRANT_EXCLUSIVE, line_data_4, 1'b1, home_id);
    answer(SRSP_COMP_ACK, AGENT_B, home_id);
    expect_quiet("ReadUnique on I", 20);
    update = '0;
    update[0+:32] = 32'hCAFE_F00D;
    update[480+:32] = 32'h0BAD_BEEF;
    mask = {4'hF, 56'h0, 4'hF};
    line_data_4 = merge_bytes(line_data_4, update, mask);
    request(OP_READ_NOSNP, AGENT_N, 8'h09, ADDR_4);
    expect_snoop("ReadNoSnp on O", SNP_RECALL, AGENT_B, line_4, '0, '0, owner);
    send_line(DIN_SNOOP, AGENT_B, owner, line_data_4, mask);
    expect_line("ReadNoSnp on O", AGENT_N, 8'h09, GRANT_NONE, line_data_4, 1'b0, home_id);
    expect_quiet("ReadNoSnp on O", 20);

    // Atomic on O: recall, execute on the merged line, install it in the line cache
    request(OP_READ_UNIQUE, AGENT_A, 8'h0A, ADDR_5);
    expect_line("ReadUnique on I", AGENT_A, 8'h0A, GRANT_EXCLUSIVE, line_data_5, 1'b1, home_id);
    answer(SRSP_COMP_ACK, AGENT_A, home_id);
    expect_quiet("ReadUnique on I", 20);
    update = '0;
    update[64+:64] = 64'h0000_0000_0000_1000;
    update[320+:64] = 64'h8765_4321_0FED_CBA9;
    mask = word_mask(1) | word_mask(5);
    line_data_5 = merge_bytes(line_data_5, update, mask);
    atomic(AGENT_B, 8'h0B, ADDR_5 + 48'd8, AMO_ADD, 1'b1, 1'b0, 64'h25);
    expect_snoop("Atomic on O", SNP_RECALL, AGENT_A, line_5, '0, '0, owner);
    send_line(DIN_SNOOP, AGENT_A, owner, line_data_5, mask);
    expect_response("Atomic on O", RSP_ATOMIC_RESULT, AGENT_B, 8'h0B, 64'h1000, home_id);
    line_data_5[64+:64] = 64'h1025;
    expect_quiet("Atomic on O", 30);

    // Atomics on the cached line: add, a 32-bit swap and a posted or
    atomic(AGENT_C, 8'h0C, ADDR_5 + 48'd8, AMO_ADD, 1'b1, 1'b0, 64'h3);
    atomic(AGENT_C, 8'h0D, ADDR_5 + 48'd44, AMO_SWAP, 1'b0, 1'b0, 64'hDEAD_BEEF);
    atomic(AGENT_D, 8'h0E, ADDR_5 + 48'd16, AMO_OR, 1'b1, 1'b1, 64'hF0);
    expect_response("Atomic in the line cache, add", RSP_ATOMIC_RESULT, AGENT_C, 8'h0C, 64'h1025,
                    home_id);
    expect_response("Atomic in the line cache, swap", RSP_ATOMIC_RESULT, AGENT_C, 8'h0D,
                    64'h8765_4321, home_id);
    word = line_data_5[128+:64];
    expect_response("Atomic in the line cache, posted or", RSP_COMP, AGENT_D, 8'h0E, 64'd0,
                    home_id);
    line_data_5[64+:64]  = 64'h1028;
    line_data_5[352+:32] = 32'hDEAD_BEEF;
    line_data_5[128+:64] = word | 64'hF0;
    expect_quiet("Atomics in the line cache", 30);

    // ReadNoSnp flushes the cached line and reads it back
    request(OP_READ_NOSNP, AGENT_N, 8'h0F, ADDR_5);
    expect_line("ReadNoSnp of a cached line", AGENT_N, 8'h0F, GRANT_NONE, line_data_5, 1'b0,
                home_id);
    expect_quiet("ReadNoSnp of a cached line", 20);

    // memory holds the written and recalled bytes
    request(OP_READ_NOSNP, AGENT_N, 8'h10, ADDR_2);
    expect_line("ReadNoSnp after WriteNoSnp", AGENT_N, 8'h10, GRANT_NONE, line_data_2, 1'b0,
                home_id);
    request(OP_READ_NOSNP, AGENT_N, 8'h11, ADDR_4);
    expect_line("ReadNoSnp after the recall", AGENT_N, 8'h11, GRANT_NONE, line_data_4, 1'b0,
                home_id);
    expect_quiet("ReadNoSnp of written lines", 20);

    // registers after the traffic
    apb_read(REG_ID, ID_VALUE);
    apb_read(REG_GEOMETRY, GEOMETRY_VALUE);
    apb_write(REG_SNOOP_TIMEOUT, 32'h123);
    apb_read(REG_SNOOP_TIMEOUT, 32'h123);
    apb_read(12'h00C, 32'h0, 1'b1);
    apb_read(REG_IRQ_STATUS, 32'h0);
    for (int index = 0; index < COUNTERS; index++) begin
      apb_read(REG_COUNTER_BASE + 12'(4 * index), 32'h0);
    end
    apb_wait();
    expect_quiet("registers", 10);

    // memory traffic of each line, as the request table gives it
    expect_memory(line_1, 2, 1);
    expect_memory(line_2, 1, 1);
    expect_memory(line_3, 2, 1);
    expect_memory(line_4, 3, 1);
    expect_memory(line_5, 3, 1);
    if (u_memory.reads.size() > 0 || u_memory.writes.size() > 0 ||
        u_memory.responses.size() > 0) begin
      fail("memory transfers still open at the end");
    end
    if (rsp_credits != CREDITS || snp_credits != CREDITS || dout_credits != CREDITS) begin
      fail($sformatf(
           "credits %0d %0d %0d at the end, expected %0d each",
           rsp_credits,
           snp_credits,
           dout_credits,
           CREDITS
           ));
    end
  endtask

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
