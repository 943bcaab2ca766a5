// Speculative return stack.
// A circular stack of return addresses in flops with a top pointer and a depth, pushed and popped
// by the S0 block. A restore puts back a block's checkpoint (pointer, depth and top entry) and
// applies the block's corrected action, and the S0 block of that cycle acts on the result. Entries
// below the top that a wrong path overwrote are not repaired. A cancelled cycle shows the stack as
// it stands and keeps it.
module sq_ras
  import sq_pkg::*;
#(
    parameter sq_cfg_t Cfg = SqLargeCfg
) (
    input logic clk_i,
    input logic rst_ni,

    output logic       top_valid_o,
    output sq_vaddr_t  top_o,
    output sq_ras_cp_t cur_o,

    input logic        s0_fire_i,
    input sq_ras_act_t s0_act_i,

    input logic        restore_i,
    input sq_ras_cp_t  restore_cp_i,
    input sq_ras_act_t restore_act_i,
    input logic        cancel_i
);

  localparam int unsigned Entries = Cfg.RasEntries;
  localparam int unsigned PtrBits = $clog2(Entries);
  localparam int unsigned DepthBits = PtrBits + 1;

  typedef logic [PtrBits-1:0] ptr_t;
  typedef logic [DepthBits-1:0] depth_t;
  typedef logic [VaddrBits-2:0] entry_t;

  // Pointer and depth after one action
  function automatic ptr_t act_ptr(input ptr_t ptr, input sq_ras_op_e op);
    unique case (op)
      SqRasPush: return ptr + 1'b1;
      SqRasPop:  return ptr - 1'b1;
      default:   return ptr;
    endcase
  endfunction

  function automatic depth_t act_depth(input depth_t depth, input sq_ras_op_e op);
    unique case (op)
      SqRasPush: return (depth == depth_t'(Entries)) ? depth : depth + 1'b1;
      SqRasPop: return (depth == '0) ? depth : depth - 1'b1;
      SqRasPopPush: return (depth == '0) ? depth_t'(1) : depth;
      default: return depth;
    endcase
  endfunction

  function automatic logic act_writes(input sq_ras_op_e op);
    return (op == SqRasPush) || (op == SqRasPopPush);
  endfunction

  entry_t entry_q[Entries];
  ptr_t ptr_q;
  depth_t depth_q;

  // Restore base
  ptr_t base_ptr;
  depth_t base_depth;
  entry_t base_top;
  sq_ras_act_t first_act;

  assign base_ptr   = restore_i ? ptr_t'(restore_cp_i.ptr) : ptr_q;
  assign base_depth = restore_i ? depth_t'(restore_cp_i.depth) : depth_q;
  assign base_top   = restore_i ? restore_cp_i.top : entry_q[ptr_q];
  assign first_act  = restore_i ? restore_act_i : '0;

  // Corrected action of the restored block; a pop reads below the restored entry, which the
  // restore does not write
  ptr_t   cur_ptr;
  depth_t cur_depth;
  entry_t cur_top;

  assign cur_ptr   = act_ptr(base_ptr, first_act.op);
  assign cur_depth = act_depth(base_depth, first_act.op);

  always_comb begin
    unique case (first_act.op)
      SqRasPush, SqRasPopPush: cur_top = first_act.push;
      SqRasPop: cur_top = entry_q[base_ptr-1'b1];
      default: cur_top = base_top;
    endcase
  end

  // The cancel arrives late, so it only picks between the restored and the held results
  logic cur_valid;
  logic held_valid;
  entry_t held_top;

  assign cur_valid   = (cur_depth != '0);
  assign held_valid  = (depth_q != '0);
  assign held_top    = entry_q[ptr_q];
  assign top_valid_o = cancel_i ? held_valid : cur_valid;
  assign top_o       = {cancel_i ? held_top : cur_top, 1'b0};

  always_comb begin
    cur_o = '0;
    if (cancel_i) begin
      cur_o.ptr = RasPtrBits'(ptr_q);
      cur_o.depth = (RasPtrBits + 1)'(depth_q);
      cur_o.top = held_valid ? held_top : '0;
    end else begin
      cur_o.ptr = RasPtrBits'(cur_ptr);
      cur_o.depth = (RasPtrBits + 1)'(cur_depth);
      cur_o.top = cur_valid ? cur_top : '0;
    end
  end

  // S0 action, picked by the late fire at the end
  ptr_t next_ptr;
  depth_t next_depth;

  assign next_ptr   = act_ptr(cur_ptr, s0_act_i.op);
  assign next_depth = act_depth(cur_depth, s0_act_i.op);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q   <= '0;
      depth_q <= '0;
    end else if (!cancel_i) begin
      ptr_q   <= s0_fire_i ? next_ptr : cur_ptr;
      depth_q <= s0_fire_i ? next_depth : cur_depth;
    end
  end

  // Entry writes, the latest of the three winning: restored top, corrected push, S0 push
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      if (!cancel_i) begin
        if (s0_fire_i && act_writes(s0_act_i.op) && next_ptr == ptr_t'(e)) begin
          entry_q[e] <= s0_act_i.push;
        end else if (act_writes(first_act.op) && cur_ptr == ptr_t'(e)) begin
          entry_q[e] <= first_act.push;
        end else if (restore_i && base_ptr == ptr_t'(e)) begin
          entry_q[e] <= restore_cp_i.top;
        end
      end
    end
  end

  // Assertions
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {s0_fire_i, restore_i, cancel_i, top_valid_o}
  ))
  else $error("sq_ras: unknown control");

  a_depth_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) depth_q <= depth_t'(Entries))
  else $error("sq_ras: depth beyond the stack size");

  a_restore_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restore_i |-> 32'(restore_cp_i.ptr) < Entries &&
      restore_cp_i.depth <= (RasPtrBits + 1)'(Entries))
  else $error("sq_ras: restored checkpoint out of range");

  a_top_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) top_valid_o |-> !$isunknown(top_o))
  else $error("sq_ras: unknown top entry");

endmodule
