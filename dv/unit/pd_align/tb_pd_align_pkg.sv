// Reference models for the pre-decode and aligner testbench
package tb_pd_align_pkg;
  import sq_pkg::*;

  // Compressed immediate layouts, as the C-extension tables list them
  typedef enum int {
    ImNone,
    ImCiw,
    ImClw,
    ImCld,
    ImCi,
    ImCiu,
    ImLui,
    Im16sp,
    ImLwsp,
    ImLdsp,
    ImSwsp,
    ImSdsp,
    ImCb,
    ImCj
  } imm_layout_e;

  // Destination immediate bit of instruction bit src (2..12), or -1
  function automatic int imm_dest(input imm_layout_e layout, input int src);
    int map[13];
    for (int i = 0; i < 13; i++) map[i] = -1;
    case (layout)
      ImCiw: begin
        map[12] = 5;
        map[11] = 4;
        map[10] = 9;
        map[9]  = 8;
        map[8]  = 7;
        map[7]  = 6;
        map[6]  = 2;
        map[5]  = 3;
      end
      ImClw: begin
        map[12] = 5;
        map[11] = 4;
        map[10] = 3;
        map[6]  = 2;
        map[5]  = 6;
      end
      ImCld: begin
        map[12] = 5;
        map[11] = 4;
        map[10] = 3;
        map[6]  = 7;
        map[5]  = 6;
      end
      ImCi, ImCiu: begin
        map[12] = 5;
        for (int i = 2; i <= 6; i++) map[i] = i - 2;
      end
      ImLui: begin
        map[12] = 17;
        for (int i = 2; i <= 6; i++) map[i] = i + 10;
      end
      Im16sp: begin
        map[12] = 9;
        map[6]  = 4;
        map[5]  = 6;
        map[4]  = 8;
        map[3]  = 7;
        map[2]  = 5;
      end
      ImLwsp: begin
        map[12] = 5;
        map[6]  = 4;
        map[5]  = 3;
        map[4]  = 2;
        map[3]  = 7;
        map[2]  = 6;
      end
      ImLdsp: begin
        map[12] = 5;
        map[6]  = 4;
        map[5]  = 3;
        map[4]  = 8;
        map[3]  = 7;
        map[2]  = 6;
      end
      ImSwsp: begin
        map[12] = 5;
        map[11] = 4;
        map[10] = 3;
        map[9]  = 2;
        map[8]  = 7;
        map[7]  = 6;
      end
      ImSdsp: begin
        map[12] = 5;
        map[11] = 4;
        map[10] = 3;
        map[9]  = 8;
        map[8]  = 7;
        map[7]  = 6;
      end
      ImCb: begin
        map[12] = 8;
        map[11] = 4;
        map[10] = 3;
        map[6]  = 7;
        map[5]  = 6;
        map[4]  = 2;
        map[3]  = 1;
        map[2]  = 5;
      end
      ImCj: begin
        map[12] = 11;
        map[11] = 4;
        map[10] = 9;
        map[9]  = 8;
        map[8]  = 10;
        map[7]  = 6;
        map[6]  = 7;
        map[5]  = 3;
        map[4]  = 2;
        map[3]  = 1;
        map[2]  = 5;
      end
      default: ;
    endcase
    return map[src];
  endfunction

  function automatic logic [31:0] imm_value(input imm_layout_e layout, input logic [15:0] insn);
    logic [31:0] value;
    int sign_bit;
    value = '0;
    for (int src = 2; src <= 12; src++) begin
      if (imm_dest(layout, src) >= 0) value[imm_dest(layout, src)] = insn[src];
    end
    if (layout inside {ImCi, ImLui, Im16sp, ImCb, ImCj}) begin
      sign_bit = imm_dest(layout, 12);
      for (int i = 0; i < 32; i++) if (i > sign_bit) value[i] = insn[12];
    end
    return value;
  endfunction

  // Expansion table
  typedef enum int {
    FmtIllegal,
    FmtI,
    FmtS,
    FmtB,
    FmtU,
    FmtJ,
    FmtR,
    FmtEbreak
  } fmt_e;

  typedef enum int {
    RegNone,
    RegRd,
    RegRdPrime,
    RegRs1Prime,
    RegRs2,
    RegX0,
    RegX1,
    RegX2
  } reg_src_e;

  typedef enum int {
    CondNone,
    CondImmNonZero,
    CondRegNonZero
  } cond_e;

  typedef struct {
    logic [15:0] mask;
    logic [15:0] match;
    cond_e cond;
    fmt_e fmt;
    imm_layout_e imm;
    logic [6:0] opcode;
    logic [2:0] funct3;
    logic [6:0] funct7;
    reg_src_e rd;
    reg_src_e rs1;
    reg_src_e rs2;
  } rvc_row_t;

  localparam int RvcRows = 36;

  function automatic rvc_row_t mk(
      input logic [15:0] mask, input logic [15:0] match, input cond_e cond, input fmt_e fmt,
      input imm_layout_e imm, input logic [6:0] opcode, input logic [2:0] funct3,
      input logic [6:0] funct7, input reg_src_e rd, input reg_src_e rs1, input reg_src_e rs2);
    rvc_row_t row;
    row.mask = mask;
    row.match = match;
    row.cond = cond;
    row.fmt = fmt;
    row.imm = imm;
    row.opcode = opcode;
    row.funct3 = funct3;
    row.funct7 = funct7;
    row.rd = rd;
    row.rs1 = rs1;
    row.rs2 = rs2;
    return row;
  endfunction

  // First matching row wins
  function automatic rvc_row_t rvc_row(input int i);
    case (i)
      0:
      return mk(
          'hE003, 'h0000, CondImmNonZero, FmtI, ImCiw, 'b0010011, 0, 0, RegRdPrime, RegX2, RegNone
      );
      1:
      return mk(
          'hE003, 'h2000, CondNone, FmtI, ImCld, 'b0000111, 3, 0, RegRdPrime, RegRs1Prime, RegNone
      );
      2:
      return mk(
          'hE003, 'h4000, CondNone, FmtI, ImClw, 'b0000011, 2, 0, RegRdPrime, RegRs1Prime, RegNone
      );
      3:
      return mk(
          'hE003, 'h6000, CondNone, FmtI, ImCld, 'b0000011, 3, 0, RegRdPrime, RegRs1Prime, RegNone
      );
      4:
      return mk(
          'hE003, 'hA000, CondNone, FmtS, ImCld, 'b0100111, 3, 0, RegNone, RegRs1Prime, RegRdPrime
      );
      5:
      return mk(
          'hE003, 'hC000, CondNone, FmtS, ImClw, 'b0100011, 2, 0, RegNone, RegRs1Prime, RegRdPrime
      );
      6:
      return mk(
          'hE003, 'hE000, CondNone, FmtS, ImCld, 'b0100011, 3, 0, RegNone, RegRs1Prime, RegRdPrime
      );
      7: return mk('hE003, 'h0001, CondNone, FmtI, ImCi, 'b0010011, 0, 0, RegRd, RegRd, RegNone);
      8:
      return mk('hE003, 'h2001, CondRegNonZero, FmtI, ImCi, 'b0011011, 0, 0, RegRd, RegRd, RegNone);
      9: return mk('hE003, 'h4001, CondNone, FmtI, ImCi, 'b0010011, 0, 0, RegRd, RegX0, RegNone);
      10:
      return mk(
          'hEF83, 'h6101, CondImmNonZero, FmtI, Im16sp, 'b0010011, 0, 0, RegX2, RegX2, RegNone
      );
      11:
      return mk(
          'hE003, 'h6001, CondImmNonZero, FmtU, ImLui, 'b0110111, 0, 0, RegRd, RegNone, RegNone
      );
      12:
      return mk(
          'hEC03,
          'h8001,
          CondNone,
          FmtI,
          ImCiu,
          'b0010011,
          5,
          'b0000000,
          RegRs1Prime,
          RegRs1Prime,
          RegNone
      );
      13:
      return mk(
          'hEC03,
          'h8401,
          CondNone,
          FmtI,
          ImCiu,
          'b0010011,
          5,
          'b0100000,
          RegRs1Prime,
          RegRs1Prime,
          RegNone
      );
      14:
      return mk(
          'hEC03, 'h8801, CondNone, FmtI, ImCi, 'b0010011, 7, 0, RegRs1Prime, RegRs1Prime, RegNone
      );
      15:
      return mk(
          'hFC63,
          'h8C01,
          CondNone,
          FmtR,
          ImNone,
          'b0110011,
          0,
          'b0100000,
          RegRs1Prime,
          RegRs1Prime,
          RegRdPrime
      );
      16:
      return mk(
          'hFC63,
          'h8C21,
          CondNone,
          FmtR,
          ImNone,
          'b0110011,
          4,
          0,
          RegRs1Prime,
          RegRs1Prime,
          RegRdPrime
      );
      17:
      return mk(
          'hFC63,
          'h8C41,
          CondNone,
          FmtR,
          ImNone,
          'b0110011,
          6,
          0,
          RegRs1Prime,
          RegRs1Prime,
          RegRdPrime
      );
      18:
      return mk(
          'hFC63,
          'h8C61,
          CondNone,
          FmtR,
          ImNone,
          'b0110011,
          7,
          0,
          RegRs1Prime,
          RegRs1Prime,
          RegRdPrime
      );
      19:
      return mk(
          'hFC63,
          'h9C01,
          CondNone,
          FmtR,
          ImNone,
          'b0111011,
          0,
          'b0100000,
          RegRs1Prime,
          RegRs1Prime,
          RegRdPrime
      );
      20:
      return mk(
          'hFC63,
          'h9C21,
          CondNone,
          FmtR,
          ImNone,
          'b0111011,
          0,
          0,
          RegRs1Prime,
          RegRs1Prime,
          RegRdPrime
      );
      21: return mk('hE003, 'hA001, CondNone, FmtJ, ImCj, 'b1101111, 0, 0, RegX0, RegNone, RegNone);
      22:
      return mk('hE003, 'hC001, CondNone, FmtB, ImCb, 'b1100011, 0, 0, RegNone, RegRs1Prime, RegX0);
      23:
      return mk('hE003, 'hE001, CondNone, FmtB, ImCb, 'b1100011, 1, 0, RegNone, RegRs1Prime, RegX0);
      24: return mk('hE003, 'h0002, CondNone, FmtI, ImCiu, 'b0010011, 1, 0, RegRd, RegRd, RegNone);
      25: return mk('hE003, 'h2002, CondNone, FmtI, ImLdsp, 'b0000111, 3, 0, RegRd, RegX2, RegNone);
      26:
      return mk(
          'hE003, 'h4002, CondRegNonZero, FmtI, ImLwsp, 'b0000011, 2, 0, RegRd, RegX2, RegNone
      );
      27:
      return mk(
          'hE003, 'h6002, CondRegNonZero, FmtI, ImLdsp, 'b0000011, 3, 0, RegRd, RegX2, RegNone
      );
      28:
      return mk(
          'hF07F, 'h8002, CondRegNonZero, FmtI, ImNone, 'b1100111, 0, 0, RegX0, RegRd, RegNone
      );
      29: return mk('hF003, 'h8002, CondNone, FmtR, ImNone, 'b0110011, 0, 0, RegRd, RegX0, RegRs2);
      30:
      return mk('hFFFF, 'h9002, CondNone, FmtEbreak, ImNone, 0, 0, 0, RegNone, RegNone, RegNone);
      31: return mk('hF07F, 'h9002, CondNone, FmtI, ImNone, 'b1100111, 0, 0, RegX1, RegRd, RegNone);
      32: return mk('hF003, 'h9002, CondNone, FmtR, ImNone, 'b0110011, 0, 0, RegRd, RegRd, RegRs2);
      33:
      return mk('hE003, 'hA002, CondNone, FmtS, ImSdsp, 'b0100111, 3, 0, RegNone, RegX2, RegRs2);
      34:
      return mk('hE003, 'hC002, CondNone, FmtS, ImSwsp, 'b0100011, 2, 0, RegNone, RegX2, RegRs2);
      default:
      return mk('hE003, 'hE002, CondNone, FmtS, ImSdsp, 'b0100011, 3, 0, RegNone, RegX2, RegRs2);
    endcase
  endfunction

  function automatic logic [4:0] reg_of(input reg_src_e src, input logic [15:0] insn);
    case (src)
      RegRd: return insn[11:7];
      RegRdPrime: return 5'd8 + 5'(insn[4:2]);
      RegRs1Prime: return 5'd8 + 5'(insn[9:7]);
      RegRs2: return insn[6:2];
      RegX1: return 5'd1;
      RegX2: return 5'd2;
      default: return 5'd0;
    endcase
  endfunction

  // Expansion model; illegal gives the raw halfword zero-extended
  function automatic void rvc_model(input logic [15:0] insn, output logic [31:0] bits,
                                    output logic illegal);
    rvc_row_t row;
    int hit;
    logic [31:0] imm;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    hit = -1;
    for (int i = 0; i < RvcRows; i++) begin
      row = rvc_row(i);
      if (hit < 0 && (insn & row.mask) == row.match) hit = i;
    end
    illegal = 1'b1;
    bits = {16'b0, insn};
    if (insn[1:0] == 2'b11 || hit < 0) return;
    row = rvc_row(hit);
    imm = imm_value(row.imm, insn);
    if (row.cond == CondImmNonZero && imm == 0) return;
    if (row.cond == CondRegNonZero && insn[11:7] == 0) return;
    rd = reg_of(row.rd, insn);
    rs1 = reg_of(row.rs1, insn);
    rs2 = reg_of(row.rs2, insn);
    illegal = 1'b0;
    case (row.fmt)
      FmtI: bits = {imm[11:0] | {row.funct7[6:1], 6'b0}, rs1, row.funct3, rd, row.opcode};
      FmtS: bits = {imm[11:5], rs2, rs1, row.funct3, imm[4:0], row.opcode};
      FmtB: bits = {imm[12], imm[10:5], rs2, rs1, row.funct3, imm[4:1], imm[11], row.opcode};
      FmtU: bits = {imm[31:12], rd, row.opcode};
      FmtJ: bits = {imm[20], imm[10:1], imm[11], imm[19:12], rd, row.opcode};
      FmtR: bits = {row.funct7, rs2, rs1, row.funct3, rd, row.opcode};
      FmtEbreak: bits = 32'h0010_0073;
      default: begin
        illegal = 1'b1;
        bits = {16'b0, insn};
      end
    endcase
  endfunction

  // Control-flow kind of a standard 32-bit instruction
  function automatic logic is_link(input logic [4:0] register);
    return register == 5'd1 || register == 5'd5;
  endfunction

  function automatic sq_cfi_e kind_of(input logic [31:0] bits);
    logic [4:0] rd;
    logic [4:0] rs1;
    rd  = bits[11:7];
    rs1 = bits[19:15];
    if (bits[6:0] == 7'b1101111) return is_link(rd) ? SqCfiCall : SqCfiJump;
    if (bits[6:0] == 7'b1100011) begin
      return (bits[14:12] == 3'd2 || bits[14:12] == 3'd3) ? SqCfiNone : SqCfiBranch;
    end
    if (bits[6:0] == 7'b1100111 && bits[14:12] == 3'd0) begin
      if (!is_link(rd) && !is_link(rs1)) return SqCfiInd;
      if (!is_link(rd)) return SqCfiRet;
      if (!is_link(rs1)) return SqCfiIndCall;
      if (rd == rs1) return SqCfiIndCall;
      return SqCfiRetCall;
    end
    return SqCfiNone;
  endfunction

  // Byte offset of jal or a branch
  function automatic logic [47:0] direct_offset_of(input logic [31:0] bits);
    logic [20:0] imm;
    imm = '0;
    if (bits[6:0] == 7'b1101111) begin
      imm[20] = bits[31];
      for (int i = 1; i <= 10; i++) imm[i] = bits[20+i];
      imm[11] = bits[20];
      for (int i = 12; i <= 19; i++) imm[i] = bits[i];
    end else begin
      for (int i = 12; i <= 20; i++) imm[i] = bits[31];
      for (int i = 5; i <= 10; i++) imm[i] = bits[20+i];
      for (int i = 1; i <= 4; i++) imm[i] = bits[7+i];
      imm[11] = bits[7];
    end
    return {{27{imm[20]}}, imm};
  endfunction

endpackage
