// Operand buffers of the reduction engine. A reduction taken from the operation queue
// claims the next of three buffers and reads its operand beats and byte masks from its
// tracker's line buffer, which answers two cycles later. Buffers are used in take order:
// the head is the oldest reduction not yet started, and a reduction that executes keeps
// its buffer until its last beat has issued. The pointers are one-hot.

module lhn_alc_reduce_operand
  import lhn_pkg::*;
  import lhn_cfg_pkg::*;
  import lhn_alc_reduce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // take from the queue
    input  logic     take_valid,
    output logic     take_ready,
    input  red_ctl_t take_ctl,

    // operand read from the line buffer
    output logic                   lb_read_valid,
    input  logic                   lb_read_ready,
    output owner_t                 lb_read_line,
    input  logic                   lb_read_return,
    input  beat_data_t [BEATS-1:0] lb_read_data,
    input  beat_mask_t [BEATS-1:0] lb_read_mask,
    input  logic       [BEATS-1:0] lb_read_poison,

    // oldest reduction not yet started
    output red_ctl_t head_ctl,
    output logic     head_valid,
    output logic     head_ready,
    input  logic     head_skip,
    input  logic     head_start,

    // reduction in execution
    output beat_data_t [BEATS-1:0] exec_operand,
    output select_t    [BEATS-1:0] exec_select,
    output logic                   exec_ready,
    output logic                   exec_poison,
    input  logic                   exec_done,

    output logic any_valid
);

  localparam int BUFFERS = 3;

  typedef logic [BUFFERS-1:0] pointer_t;

  // Element selects of one beat: an element is taken when its bytes are set. The
  // tracker has already turned away partly masked elements.
  function automatic select_t beat_select(beat_mask_t mask, logic size64);
    select_t select;
    for (int element = 0; element < LANE_ELEMS; element++) begin
      select[element] = size64 ? &mask[(element/2)*8+:8] : &mask[element*4+:4];
    end
    return select;
  endfunction

  function automatic pointer_t pointer_next(pointer_t pointer);
    return {pointer[BUFFERS-2:0], pointer[BUFFERS-1]};
  endfunction

  pointer_t                         buf_valid_q;
  pointer_t                         buf_ready_q;
  pointer_t                         buf_poison_q;
  red_ctl_t                         buf_ctl_q     [BUFFERS];
  beat_data_t [BEATS-1:0]           buf_operand_q [BUFFERS];
  select_t    [BEATS-1:0]           buf_select_q  [BUFFERS];
  pointer_t                         take_ptr_q;
  pointer_t                         head_ptr_q;
  pointer_t                         exec_ptr_q;
  logic       [      1:0]           return_valid_q;
  pointer_t                         return_ptr_q  [2];
  logic                             take_fire;
  logic                             take_buffer_busy;

  // Take
  // The operand read leaves with the take, so a reduction that cannot read stays in the
  // queue. A void reduction reads nothing.
  assign take_buffer_busy = |(take_ptr_q & buf_valid_q);
  assign lb_read_valid = take_valid && !take_buffer_busy && !take_ctl.void_end;
  assign lb_read_line = OWNER_W'(take_ctl.trk);
  assign take_ready = !take_buffer_busy && (take_ctl.void_end || lb_read_ready);
  assign take_fire = take_valid && take_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_ptr_q     <= pointer_t'(1);
      head_ptr_q     <= pointer_t'(1);
      exec_ptr_q     <= '0;
      return_valid_q <= '0;
    end else begin
      if (take_fire) begin
        take_ptr_q <= pointer_next(take_ptr_q);
      end
      if (head_skip || head_start) begin
        head_ptr_q <= pointer_next(head_ptr_q);
      end
      if (head_start) begin
        exec_ptr_q <= head_ptr_q;
      end
      return_valid_q <= {return_valid_q[0], take_fire && !take_ctl.void_end};
    end
  end

  always_ff @(posedge clk) begin
    return_ptr_q[0] <= take_ptr_q;
    return_ptr_q[1] <= return_ptr_q[0];
  end

  // Buffers
  for (genvar index = 0; index < BUFFERS; index++) begin : gen_buffer
    logic take_here;
    logic return_here;
    logic leave_here;

    assign take_here = take_fire && take_ptr_q[index];
    assign return_here = lb_read_return && return_valid_q[1] && return_ptr_q[1][index];
    assign leave_here = (head_skip && head_ptr_q[index]) || (exec_done && exec_ptr_q[index]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        buf_valid_q[index] <= 1'b0;
        buf_ready_q[index] <= 1'b0;
      end else begin
        if (take_here || leave_here) begin
          buf_valid_q[index] <= take_here;
        end
        if (take_here || return_here) begin
          buf_ready_q[index] <= take_here ? take_ctl.void_end : 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (take_here) begin
        buf_ctl_q[index]    <= take_ctl;
        buf_poison_q[index] <= 1'b0;
      end
      if (return_here) begin
        buf_operand_q[index] <= lb_read_data;
        buf_poison_q[index]  <= |lb_read_poison;
        for (int beat = 0; beat < BEATS; beat++) begin
          buf_select_q[index][beat] <= beat_select(lb_read_mask[beat], buf_ctl_q[index].size64);
        end
      end
    end
  end

  // Head and execution reads
  assign head_valid = |(head_ptr_q & buf_valid_q);
  assign head_ready = |(head_ptr_q & buf_valid_q & buf_ready_q);
  assign exec_ready = |(exec_ptr_q & buf_ready_q);
  assign exec_poison = |(exec_ptr_q & buf_poison_q);

  always_comb begin
    head_ctl     = '0;
    exec_operand = '0;
    exec_select  = '0;
    for (int index = 0; index < BUFFERS; index++) begin
      head_ctl |= buf_ctl_q[index] & {($bits(red_ctl_t)){head_ptr_q[index]}};
      exec_operand |= buf_operand_q[index] & {($bits(exec_operand)){exec_ptr_q[index]}};
      exec_select |= buf_select_q[index] & {($bits(exec_select)){exec_ptr_q[index]}};
    end
  end

  assign any_valid = buf_valid_q != '0;

endmodule
