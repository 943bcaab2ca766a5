// Proof harness of the return stack.
// The harness keeps the stack as the specification describes it (a circular buffer with a top
// pointer and a depth) and applies the same restore, corrected action and S0 action every cycle.
// Like the FTQ, it saves the unit's checkpoint of a block and restores it later. The unit's top,
// top-valid flag and checkpoint must match the stack, and a restore without an action must give
// back exactly the checkpoint it was handed.
module sq_formal_ras
  import sq_pkg::*;
  import sq_formal_pkg::*;
#(
    parameter bit EmptyPop = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                         s0_fire_i,
    input sq_ras_op_e                   s0_op_i,
    input logic       [RasFreeBits-1:0] s0_push_i,
    input logic                         capture_i,
    input logic                         restore_i,
    input sq_ras_op_e                   restore_op_i,
    input logic       [RasFreeBits-1:0] restore_push_i,

    output logic top_valid_o,
    output logic saved_valid_o,
    output logic saved_empty_o
);

  localparam int unsigned Entries = RasCfg.RasEntries;
  localparam int unsigned PtrBits = $clog2(Entries);
  localparam int unsigned DepthBits = PtrBits + 1;

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [DepthBits-1:0] depth_t;
  typedef logic [VaddrBits-2:0] entry_t;

  // Unit at the proof size
  sq_vaddr_t top;
  sq_ras_cp_t cur;
  sq_ras_act_t s0_act;
  sq_ras_act_t restore_act;
  sq_ras_cp_t restore_cp;
  sq_ras_cp_t saved_q;
  logic saved_valid_q;
  logic [RasPtrBits-1:0] restore_ptr;
  logic [RasPtrBits:0] restore_depth;
  entry_t restore_top;

  assign restore_cp = saved_q;
  assign saved_valid_o = saved_valid_q;
  assign saved_empty_o = saved_q.depth == '0;
  assign restore_ptr = saved_q.ptr;
  assign restore_depth = saved_q.depth;
  assign restore_top = saved_q.top;

  always_comb begin
    s0_act = '0;
    s0_act.op = s0_op_i;
    s0_act.push = entry_t'(s0_push_i);
    restore_act = '0;
    restore_act.op = restore_op_i;
    restore_act.push = entry_t'(restore_push_i);
  end

  sq_formal_ras_dut u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .top_valid_o  (top_valid_o),
      .top_o        (top),
      .cur_o        (cur),
      .s0_fire_i    (s0_fire_i),
      .s0_act_i     (s0_act),
      .restore_i    (restore_i),
      .restore_cp_i (restore_cp),
      .restore_act_i(restore_act)
  );

  // Stack as specified
  ptr_t ptr_q;
  depth_t depth_q;
  entry_t [Entries-1:0] entry_q;

  typedef struct packed {
    ptr_t ptr;
    depth_t depth;
    entry_t [Entries-1:0] entry;
  } stack_t;

  stack_t restored;
  stack_t current;
  stack_t next;
  ptr_t cur_ptr;
  depth_t cur_depth;
  entry_t [Entries-1:0] cur_entry;

  // One action: a push advances and writes, a pop steps back, and the depth stays at zero
  function automatic stack_t apply(input stack_t stack, input sq_ras_op_e op, input entry_t push);
    stack_t result;
    result = stack;
    if (op == SqRasPop || op == SqRasPopPush) begin
      result.ptr = result.ptr - 1'b1;
      if (result.depth != '0) result.depth = result.depth - 1'b1;
    end
    if (op == SqRasPush || op == SqRasPopPush) begin
      result.ptr = result.ptr + 1'b1;
      result.entry[result.ptr] = push;
      if (result.depth != depth_t'(Entries)) result.depth = result.depth + 1'b1;
    end
    return result;
  endfunction

  always_comb begin
    restored.ptr   = ptr_q;
    restored.depth = depth_q;
    restored.entry = entry_q;
    if (restore_i) begin
      restored.ptr = ptr_t'(restore_ptr);
      restored.depth = depth_t'(restore_depth);
      restored.entry[ptr_t'(restore_ptr)] = restore_top;
    end
    current = restore_i ? apply(restored, restore_op_i, entry_t'(restore_push_i)) : restored;
    next = s0_fire_i ? apply(current, s0_op_i, entry_t'(s0_push_i)) : current;
  end

  assign cur_ptr   = current.ptr;
  assign cur_depth = current.depth;
  assign cur_entry = current.entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q   <= '0;
      depth_q <= '0;
    end else begin
      ptr_q   <= next.ptr;
      depth_q <= next.depth;
    end
  end

  // Saved checkpoint, taken from the unit as the FTQ takes a block's
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saved_valid_q <= 1'b0;
      saved_q <= '0;
    end else if (capture_i) begin
      saved_valid_q <= 1'b1;
      saved_q <= cur;
    end
  end

  // Entries are not reset, like the unit's. Only entries under the depth are compared.
  always_ff @(posedge clk_i) begin
    entry_q <= next.entry;
  end

  // Environment
`ifdef FORMAL
  logic formal_start_q = 1'b1;

  always_ff @(posedge clk_i) formal_start_q <= 1'b0;

  always_comb begin
    assume (rst_ni == !formal_start_q);
  end
`endif

  // Only a saved checkpoint is restored
  m_restore_saved :
  assume property (@(posedge clk_i) !rst_ni || !restore_i || saved_valid_q);

  // Without EmptyPop no action pops an empty stack
  m_no_empty_pop :
  assume property (@(posedge clk_i) !rst_ni || EmptyPop ||
      !(restore_i && restored.depth == '0 &&
        (restore_op_i == SqRasPop || restore_op_i == SqRasPopPush)) &&
      !(s0_fire_i && cur_depth == '0 && (s0_op_i == SqRasPop || s0_op_i == SqRasPopPush)));

  // Checks
  logic top_bad;
  logic checkpoint_bad;
  logic restore_bad;

  always_comb begin
    top_bad = top_valid_o != (cur_depth != '0) ||
        (top_valid_o && top != {cur_entry[cur_ptr], 1'b0});
    checkpoint_bad = 32'(cur.ptr) != 32'(cur_ptr) || 32'(cur.depth) != 32'(cur_depth) ||
        cur.top != (top_valid_o ? cur_entry[cur_ptr] : '0);
    restore_bad = restore_i && restore_op_i == SqRasNone &&
        (cur.ptr != restore_ptr || cur.depth != restore_depth ||
         top_valid_o != (restore_depth != '0) ||
         (top_valid_o && top != {restore_top, 1'b0}));
  end

  // Proof properties
  a_ras_restore :
  assert property (@(posedge clk_i) !rst_ni || !restore_bad);

  a_ras_top :
  assert property (@(posedge clk_i) !rst_ni || !top_bad);

  a_ras_checkpoint :
  assert property (@(posedge clk_i) !rst_ni || !checkpoint_bad);

  c_ras_overflow_restore :
  cover property (@(posedge clk_i) rst_ni && restore_i && restore_op_i == SqRasPop &&
      depth_q == depth_t'(Entries) && top_valid_o);

  // Concurrent forms for simulation
`ifndef FORMAL
  s_ras_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_i && restore_op_i == SqRasNone |-> cur.ptr == restore_ptr &&
      cur.depth == restore_depth &&
      (restore_depth == '0 || top[VaddrBits-1:1] == restore_top));

  s_ras_push_then_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s0_fire_i && s0_op_i == SqRasPush ##1 !restore_i |->
      top_valid_o && top[VaddrBits-1:1] == entry_t'($past(
      s0_push_i
  )));

  s_ras_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !top_bad);

  s_ras_checkpoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !checkpoint_bad);
`endif

endmodule
