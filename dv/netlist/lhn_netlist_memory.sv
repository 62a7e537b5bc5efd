// AXI4 memory for the netlist testbench, one line per burst, answered in order

module lhn_netlist_memory
  import lhn_netlist_pkg::*;
#(
    parameter int HALF_PERIOD = 5,
    parameter longint READ_LATENCY = 6,
    parameter longint WRITE_LATENCY = 3,
    parameter int ID_W = 6
) (
    input logic clk,
    input logic rst_n,

    // write address
    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic [       2:0] awsize,
    input  logic [       1:0] awburst,
    input  logic              awvalid,
    output logic              awready,

    // write data
    input  logic [    BEAT_W-1:0] wdata,
    input  logic [BEAT_BYTES-1:0] wstrb,
    input  logic                  wlast,
    input  logic                  wuser,
    input  logic                  wvalid,
    output logic                  wready,

    // write response
    output logic [ID_W-1:0] bid,
    output logic [     1:0] bresp,
    output logic            bvalid,
    input  logic            bready,

    // read address
    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic [       2:0] arsize,
    input  logic [       1:0] arburst,
    input  logic              arvalid,
    output logic              arready,

    // read data
    output logic [  ID_W-1:0] rid,
    output logic [BEAT_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              ruser,
    output logic              rvalid,
    input  logic              rready
);

  localparam int MAX_READS = 32;
  localparam int MAX_WRITES = 16;

  typedef struct {
    logic [ID_W-1:0] id;
    line_t line;
    longint due;
  } burst_t;

  typedef struct {
    beat_t data;
    logic [BEAT_BYTES-1:0] strobe;
    logic last;
    logic poison;
  } write_beat_t;

  // contents, one poison bit per beat
  line_data_t contents[line_t];
  logic [1:0] contents_poison[line_t];

  // counts read by the test
  int read_count[line_t];
  int write_count[line_t];
  int errors;
  longint cycle;

  burst_t reads[$];
  burst_t writes[$];
  burst_t responses[$];
  write_beat_t write_beats[$];
  logic read_beat;
  int writes_open;

  initial begin
    errors = 0;
    cycle = 0;
    read_beat = 1'b0;
    writes_open = 0;
    awready = 1'b0;
    wready = 1'b0;
    arready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    ruser = 1'b0;
  end

  function automatic void fail(string text);
    errors++;
    $display("[%0t] memory: ERROR %s", $time, text);
  endfunction

  function automatic line_data_t line_contents(line_t line);
    return contents.exists(line) ? contents[line] : line_pattern(line);
  endfunction

  function automatic logic [1:0] line_poison(line_t line);
    return contents_poison.exists(line) ? contents_poison[line] : 2'b00;
  endfunction

  // every burst is one aligned line of two 32-byte beats
  function automatic void check_burst(string channel, logic [ADDR_W-1:0] addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst);
    if ($isunknown({addr, len, size, burst})) begin
      fail($sformatf("%s with an unknown field", channel));
    end else if (len != 8'd1 || size != 3'd5 || burst != 2'd1 || addr[5:0] != 6'd0) begin
      fail($sformatf(
           "%s addr 0x%h len %0d size %0d burst %0d is not one aligned line",
           channel,
           addr,
           len,
           size,
           burst
           ));
    end
  endfunction

  // A full beat takes WUSER as its poison, a partial one adds it.
  function automatic void apply_write(burst_t burst, write_beat_t beat[2]);
    line_data_t data;
    logic [1:0] poison;
    data   = line_contents(burst.line);
    poison = line_poison(burst.line);
    for (int index = 0; index < 2; index++) begin
      if ($isunknown(beat[index].strobe) || $isunknown(beat[index].poison)) begin
        fail($sformatf(
             "write of line 0x%h beat %0d with unknown strobes or WUSER", burst.line, index));
      end
      for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
        if (beat[index].strobe[byte_index]) begin
          if ($isunknown(beat[index].data[8*byte_index+:8])) begin
            fail($sformatf(
                 "write of line 0x%h beat %0d byte %0d is unknown", burst.line, index, byte_index));
          end
          data[BEAT_W*index+8*byte_index+:8] = beat[index].data[8*byte_index+:8];
        end
      end
      if (beat[index].strobe == '1) begin
        poison[index] = beat[index].poison;
      end else begin
        poison[index] = poison[index] | beat[index].poison;
      end
    end
    contents[burst.line] = data;
    contents_poison[burst.line] = poison;
  endfunction

  // Transfers, sampled just before the clock edge that takes them
  always @(negedge clk) begin
    #(HALF_PERIOD - 1);
    cycle++;
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      responses.delete();
      write_beats.delete();
      read_beat   = 1'b0;
      writes_open = 0;
    end else begin
      if ($isunknown({awvalid, wvalid, bready, arvalid, rready})) begin
        fail("an AXI valid or ready of the home is unknown");
      end

      // read address
      if (arvalid === 1'b1 && arready) begin
        burst_t burst;
        check_burst("AR", araddr, arlen, arsize, arburst);
        burst.id   = arid;
        burst.line = addr_line(araddr);
        burst.due  = cycle + READ_LATENCY;
        reads.push_back(burst);
        read_count[burst.line] = read_count.exists(burst.line) ? read_count[burst.line] + 1 : 1;
        if (reads.size() > MAX_READS) begin
          fail($sformatf("%0d reads outstanding", reads.size()));
        end
      end

      // read data
      if (rvalid && rready === 1'b1) begin
        if (read_beat) begin
          void'(reads.pop_front());
        end
        read_beat = !read_beat;
      end

      // write address and data
      if (awvalid === 1'b1 && awready) begin
        burst_t burst;
        check_burst("AW", awaddr, awlen, awsize, awburst);
        burst.id   = awid;
        burst.line = addr_line(awaddr);
        burst.due  = 0;
        writes.push_back(burst);
        write_count[burst.line] = write_count.exists(burst.line) ? write_count[burst.line] + 1 : 1;
        writes_open++;
        if (writes_open > MAX_WRITES) begin
          fail($sformatf("%0d writes outstanding", writes_open));
        end
      end
      if (wvalid === 1'b1 && wready) begin
        write_beat_t beat;
        beat.data   = wdata;
        beat.strobe = wstrb;
        beat.last   = wlast;
        beat.poison = wuser;
        write_beats.push_back(beat);
      end

      // a burst is written once its address and both beats are in
      if (writes.size() > 0 && write_beats.size() >= 2) begin
        write_beat_t beats[2];
        burst_t burst;
        burst = writes.pop_front();
        beats[0] = write_beats.pop_front();
        beats[1] = write_beats.pop_front();
        if (beats[0].last !== 1'b0 || beats[1].last !== 1'b1) begin
          fail($sformatf(
               "write of line 0x%h has WLAST %b on its beats",
               burst.line,
               {
                 beats[1].last, beats[0].last
               }
               ));
        end
        apply_write(burst, beats);
        burst.due = cycle + WRITE_LATENCY;
        responses.push_back(burst);
      end

      // write response
      if (bvalid && bready === 1'b1) begin
        void'(responses.pop_front());
        writes_open--;
      end
    end
  end

  // Outputs for the next edge
  always @(posedge clk) begin
    #1;
    awready = rst_n;
    wready = rst_n;
    arready = rst_n;

    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = 2'd0;
    rlast = 1'b0;
    ruser = 1'b0;
    if (rst_n && reads.size() > 0 && reads[0].due <= cycle) begin
      line_data_t data;
      logic [1:0] poison;
      data = line_contents(reads[0].line);
      poison = line_poison(reads[0].line);
      rvalid = 1'b1;
      rid = reads[0].id;
      rdata = data[BEAT_W*read_beat+:BEAT_W];
      rlast = read_beat;
      ruser = poison[read_beat];
    end

    bvalid = 1'b0;
    bid = '0;
    bresp = 2'd0;
    if (rst_n && responses.size() > 0 && responses[0].due <= cycle) begin
      bvalid = 1'b1;
      bid = responses[0].id;
    end
  end

endmodule
