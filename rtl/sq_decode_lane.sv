// One F4 lane: an expanded 32-bit RV64GC instruction into one micro-op
module sq_decode_lane
  import sq_pkg::*;
(
    input  sq_inst_t inst_i,
    output sq_uop_t  uop_o
);

  // Major opcodes
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpMiscMem = 7'b0001111;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpAuipc = 7'b0010111;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpAmo = 7'b0101111;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpMadd = 7'b1000011;
  localparam logic [6:0] OpMsub = 7'b1000111;
  localparam logic [6:0] OpNmsub = 7'b1001011;
  localparam logic [6:0] OpNmadd = 7'b1001111;
  localparam logic [6:0] OpFp = 7'b1010011;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpSystem = 7'b1110011;

  // Fixed SYSTEM encodings
  localparam logic [31:0] InsnEcall = 32'h0000_0073;
  localparam logic [31:0] InsnEbreak = 32'h0010_0073;
  localparam logic [31:0] InsnSret = 32'h1020_0073;
  localparam logic [31:0] InsnMret = 32'h3020_0073;
  localparam logic [31:0] InsnWfi = 32'h1050_0073;
  localparam logic [6:0] Funct7SfenceVma = 7'b0001001;

  // AMO function codes
  localparam logic [4:0] AmoLr = 5'b00010;
  localparam logic [4:0] AmoSc = 5'b00011;
  localparam logic [4:0] AmoSwap = 5'b00001;
  localparam logic [4:0] AmoAdd = 5'b00000;
  localparam logic [4:0] AmoXor = 5'b00100;
  localparam logic [4:0] AmoAnd = 5'b01100;
  localparam logic [4:0] AmoOr = 5'b01000;
  localparam logic [4:0] AmoMin = 5'b10000;
  localparam logic [4:0] AmoMax = 5'b10100;
  localparam logic [4:0] AmoMinu = 5'b11000;
  localparam logic [4:0] AmoMaxu = 5'b11100;

  // OP-FP function codes (funct7 without the format bits)
  localparam logic [4:0] FpAdd = 5'b00000;
  localparam logic [4:0] FpSub = 5'b00001;
  localparam logic [4:0] FpMul = 5'b00010;
  localparam logic [4:0] FpDiv = 5'b00011;
  localparam logic [4:0] FpSqrt = 5'b01011;
  localparam logic [4:0] FpSgnj = 5'b00100;
  localparam logic [4:0] FpMinMax = 5'b00101;
  localparam logic [4:0] FpCvtFmt = 5'b01000;
  localparam logic [4:0] FpCompare = 5'b10100;
  localparam logic [4:0] FpMvXClass = 5'b11100;
  localparam logic [4:0] FpCvtToInt = 5'b11000;
  localparam logic [4:0] FpCvtFromInt = 5'b11010;
  localparam logic [4:0] FpMvFromX = 5'b11110;

  localparam logic [1:0] FmtSingle = 2'b00;
  localparam logic [1:0] FmtDouble = 2'b01;

  typedef enum logic [2:0] {
    ImmNone,
    ImmI,
    ImmS,
    ImmB,
    ImmU,
    ImmJ,
    ImmShamt,
    ImmCsr
  } imm_format_e;

  // Instruction fields
  logic [31:0] bits;
  logic [ 6:0] opcode;
  logic [ 2:0] funct3;
  logic [ 6:0] funct7;
  logic [ 4:0] funct5;
  logic [ 1:0] fp_format;
  logic [ 4:0] rd;
  logic [ 4:0] rs2;
  logic        rm_legal;
  logic        fp_format_legal;

  assign bits = inst_i.bits;
  assign opcode = bits[6:0];
  assign rd = bits[11:7];
  assign funct3 = bits[14:12];
  assign rs2 = bits[24:20];
  assign funct7 = bits[31:25];
  assign funct5 = bits[31:27];
  assign fp_format = bits[26:25];
  assign rm_legal = (funct3 != 3'b101) && (funct3 != 3'b110);
  assign fp_format_legal = (fp_format == FmtSingle) || (fp_format == FmtDouble);

  // Opcode decode
  logic legal;
  sq_uop_class_e uop_class;
  imm_format_e imm_format;
  logic writes_int;
  logic writes_fp;
  logic rs1_read;
  logic rs1_fp;
  logic rs2_read;
  logic rs2_fp;
  logic rs3_read;

  always_comb begin
    legal = 1'b0;
    uop_class = SqUopAlu;
    imm_format = ImmNone;
    writes_int = 1'b0;
    writes_fp = 1'b0;
    rs1_read = 1'b0;
    rs1_fp = 1'b0;
    rs2_read = 1'b0;
    rs2_fp = 1'b0;
    rs3_read = 1'b0;

    unique case (opcode)
      OpLoad: begin
        legal = funct3 != 3'b111;
        uop_class = SqUopLoad;
        imm_format = ImmI;
        writes_int = 1'b1;
        rs1_read = 1'b1;
      end

      OpLoadFp: begin
        legal = (funct3 == 3'b010) || (funct3 == 3'b011);
        uop_class = SqUopFpLoad;
        imm_format = ImmI;
        writes_fp = 1'b1;
        rs1_read = 1'b1;
      end

      // fence ignores fm, rs1 and rd, and fence.i its whole immediate and registers
      OpMiscMem: begin
        legal = (funct3 == 3'b000) || (funct3 == 3'b001);
        uop_class = funct3[0] ? SqUopFenceI : SqUopFence;
      end

      OpImm: begin
        unique case (funct3)
          3'b001:  legal = funct7[6:1] == 6'b000000;
          3'b101:  legal = (funct7[6:1] == 6'b000000) || (funct7[6:1] == 6'b010000);
          default: legal = 1'b1;
        endcase
        imm_format = (funct3[1:0] == 2'b01) ? ImmShamt : ImmI;
        writes_int = 1'b1;
        rs1_read   = 1'b1;
      end

      OpAuipc, OpLui: begin
        legal = 1'b1;
        imm_format = ImmU;
        writes_int = 1'b1;
      end

      OpImm32: begin
        unique case (funct3)
          3'b000:  legal = 1'b1;
          3'b001:  legal = funct7 == 7'b0000000;
          3'b101:  legal = (funct7 == 7'b0000000) || (funct7 == 7'b0100000);
          default: legal = 1'b0;
        endcase
        imm_format = (funct3 == 3'b000) ? ImmI : ImmShamt;
        writes_int = 1'b1;
        rs1_read   = 1'b1;
      end

      OpStore: begin
        legal = !funct3[2];
        uop_class = SqUopStore;
        imm_format = ImmS;
        rs1_read = 1'b1;
        rs2_read = 1'b1;
      end

      OpStoreFp: begin
        legal = (funct3 == 3'b010) || (funct3 == 3'b011);
        uop_class = SqUopFpStore;
        imm_format = ImmS;
        rs1_read = 1'b1;
        rs2_read = 1'b1;
        rs2_fp = 1'b1;
      end

      OpAmo: begin
        unique case (funct5)
          AmoLr: legal = rs2 == 5'd0;
          AmoSc, AmoSwap, AmoAdd, AmoXor, AmoAnd, AmoOr, AmoMin, AmoMax, AmoMinu, AmoMaxu:
          legal = 1'b1;
          default: legal = 1'b0;
        endcase
        if ((funct3 != 3'b010) && (funct3 != 3'b011)) legal = 1'b0;
        uop_class  = SqUopAmo;
        writes_int = 1'b1;
        rs1_read   = 1'b1;
        rs2_read   = funct5 != AmoLr;
      end

      OpReg, OpReg32: begin
        unique case (funct7)
          7'b0000000: begin
            legal = (opcode == OpReg) || (funct3 == 3'b000) || (funct3 == 3'b001) ||
                (funct3 == 3'b101);
            uop_class = SqUopAlu;
          end
          7'b0100000: begin
            legal = (funct3 == 3'b000) || (funct3 == 3'b101);
            uop_class = SqUopAlu;
          end
          7'b0000001: begin
            legal = (opcode == OpReg) || (funct3 == 3'b000) || funct3[2];
            uop_class = funct3[2] ? SqUopDiv : SqUopMul;
          end
          default: legal = 1'b0;
        endcase
        writes_int = 1'b1;
        rs1_read   = 1'b1;
        rs2_read   = 1'b1;
      end

      OpMadd, OpMsub, OpNmsub, OpNmadd: begin
        legal = fp_format_legal && rm_legal;
        uop_class = SqUopFpFma;
        writes_fp = 1'b1;
        rs1_read = 1'b1;
        rs1_fp = 1'b1;
        rs2_read = 1'b1;
        rs2_fp = 1'b1;
        rs3_read = 1'b1;
      end

      OpFp: begin
        uop_class = SqUopFp;
        rs1_read  = 1'b1;
        unique case (funct5)
          FpAdd, FpSub, FpMul, FpDiv: begin
            legal = rm_legal;
            writes_fp = 1'b1;
            rs1_fp = 1'b1;
            rs2_read = 1'b1;
            rs2_fp = 1'b1;
          end
          FpSqrt: begin
            legal = rm_legal && (rs2 == 5'd0);
            writes_fp = 1'b1;
            rs1_fp = 1'b1;
          end
          FpSgnj: begin
            legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
            writes_fp = 1'b1;
            rs1_fp = 1'b1;
            rs2_read = 1'b1;
            rs2_fp = 1'b1;
          end
          FpMinMax: begin
            legal = (funct3 == 3'b000) || (funct3 == 3'b001);
            writes_fp = 1'b1;
            rs1_fp = 1'b1;
            rs2_read = 1'b1;
            rs2_fp = 1'b1;
          end
          FpCvtFmt: begin
            // fcvt.s.d names the source format in rs2, fcvt.d.s likewise
            legal = rm_legal && (rs2 == {4'b0000, ~fp_format[0]});
            writes_fp = 1'b1;
            rs1_fp = 1'b1;
          end
          FpCompare: begin
            legal = (funct3 == 3'b000) || (funct3 == 3'b001) || (funct3 == 3'b010);
            writes_int = 1'b1;
            rs1_fp = 1'b1;
            rs2_read = 1'b1;
            rs2_fp = 1'b1;
          end
          FpMvXClass: begin
            legal = (rs2 == 5'd0) && ((funct3 == 3'b000) || (funct3 == 3'b001));
            writes_int = 1'b1;
            rs1_fp = 1'b1;
          end
          FpCvtToInt: begin
            legal = rm_legal && (rs2[4:2] == 3'b000);
            writes_int = 1'b1;
            rs1_fp = 1'b1;
          end
          FpCvtFromInt: begin
            legal = rm_legal && (rs2[4:2] == 3'b000);
            writes_fp = 1'b1;
          end
          FpMvFromX: begin
            legal = (rs2 == 5'd0) && (funct3 == 3'b000);
            writes_fp = 1'b1;
          end
          default: legal = 1'b0;
        endcase
        if (fp_format[1]) legal = 1'b0;
      end

      OpBranch: begin
        legal = funct3[2:1] != 2'b01;
        uop_class = SqUopBranch;
        imm_format = ImmB;
        rs1_read = 1'b1;
        rs2_read = 1'b1;
      end

      OpJalr: begin
        legal = funct3 == 3'b000;
        uop_class = SqUopJalr;
        imm_format = ImmI;
        writes_int = 1'b1;
        rs1_read = 1'b1;
      end

      OpJal: begin
        legal = 1'b1;
        uop_class = SqUopJal;
        imm_format = ImmJ;
        writes_int = 1'b1;
      end

      OpSystem: begin
        unique case (funct3)
          3'b000: begin
            uop_class = SqUopSystem;
            if ((funct7 == Funct7SfenceVma) && (rd == 5'd0)) begin
              legal = 1'b1;
              rs1_read = 1'b1;
              rs2_read = 1'b1;
            end else begin
              legal = (bits == InsnEcall) || (bits == InsnEbreak) || (bits == InsnSret) ||
                  (bits == InsnMret) || (bits == InsnWfi);
            end
          end
          3'b001, 3'b010, 3'b011: begin
            legal = 1'b1;
            uop_class = SqUopCsr;
            writes_int = 1'b1;
            rs1_read = 1'b1;
          end
          3'b101, 3'b110, 3'b111: begin
            legal = 1'b1;
            uop_class = SqUopCsr;
            imm_format = ImmCsr;
            writes_int = 1'b1;
          end
          default: legal = 1'b0;
        endcase
      end

      default: legal = 1'b0;
    endcase
  end

  // Immediate
  logic [31:0] imm;

  always_comb begin
    unique case (imm_format)
      ImmI: imm = {{20{bits[31]}}, bits[31:20]};
      ImmS: imm = {{20{bits[31]}}, bits[31:25], bits[11:7]};
      ImmB: imm = {{19{bits[31]}}, bits[31], bits[7], bits[30:25], bits[11:8], 1'b0};
      ImmU: imm = {bits[31:12], 12'd0};
      ImmJ: imm = {{11{bits[31]}}, bits[31], bits[19:12], bits[20], bits[30:21], 1'b0};
      ImmShamt: imm = {26'd0, bits[25:20]};
      ImmCsr: imm = {27'd0, bits[19:15]};
      default: imm = '0;
    endcase
  end

  // Micro-op
  always_comb begin
    uop_o = '0;
    uop_o.ftq_idx = inst_i.ftq_idx;
    uop_o.offset = inst_i.offset;
    uop_o.len_hw = inst_i.rvc ? 3'd1 : 3'd2;
    uop_o.insn = bits;

    if (inst_i.exc != SqExcNone) begin
      uop_o.cls = SqUopException;
      uop_o.exc = inst_i.exc;
      uop_o.imm = inst_i.exc_upper ? 32'd2 : 32'd0;
    end else if (inst_i.rvc_illegal || !legal) begin
      uop_o.cls = SqUopException;
      uop_o.exc = SqExcIllegal;
    end else begin
      uop_o.cls = uop_class;
      uop_o.exc = SqExcNone;
      uop_o.imm = imm;
      uop_o.rd_valid = writes_fp || (writes_int && (rd != 5'd0));
      uop_o.rd_fp = writes_fp;
      uop_o.rs1_valid = rs1_read;
      uop_o.rs1_fp = rs1_fp;
      uop_o.rs2_valid = rs2_read;
      uop_o.rs2_fp = rs2_fp;
      uop_o.rs3_valid = rs3_read;
    end
  end

endmodule
