// Behavioral RV32IM core

module srr_core_model
  import srr_pkg::*;
#(
    parameter logic [31:0] HartId = 32'd0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    output srr_axi_req_t axi_req_o,
    input  srr_axi_rsp_t axi_rsp_i,
    output srr_commit_t  commit_o,
    output logic         parity_error_o,
    output logic         halted_o,
    input  srr_restore_t restore_i
);

  // Opcodes
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpAuipc = 7'b0010111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpMiscMem = 7'b0001111;
  localparam logic [6:0] OpSystem = 7'b1110011;

  // Machine CSRs
  localparam logic [11:0] CsrMstatus = 12'h300;
  localparam logic [11:0] CsrMtvec = 12'h305;
  localparam logic [11:0] CsrMscratch = 12'h340;
  localparam logic [11:0] CsrMepc = 12'h341;
  localparam logic [11:0] CsrMcause = 12'h342;
  localparam logic [11:0] CsrMhartid = 12'hF14;

  // Trap causes
  localparam logic [31:0] CauseIllegal = 32'd2;
  localparam logic [31:0] CauseBreakpoint = 32'd3;
  localparam logic [31:0] CauseLoadMisaligned = 32'd4;
  localparam logic [31:0] CauseLoadFault = 32'd5;
  localparam logic [31:0] CauseStoreMisaligned = 32'd6;
  localparam logic [31:0] CauseEcall = 32'd11;

  // mstatus fields
  localparam int unsigned MstatusMie = 3;
  localparam int unsigned MstatusMpie = 7;
  localparam logic [31:0] MstatusMpp = 32'h0000_1800;

  localparam int unsigned CommitWidth = $bits(srr_commit_t);

  // Result of executing one instruction
  typedef struct packed {
    logic        load;
    logic        store;
    logic        trap;
    logic [31:0] cause;
    logic        mret;
    logic        csr_write;
    logic [11:0] csr_address;
    logic [31:0] csr_value;
    logic        rd_write;
    logic [4:0]  rd;
    logic [31:0] rd_value;
    logic [31:0] next_pc;
    logic [31:0] address;
    logic [2:0]  funct3;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
  } exec_t;

  // Memory instruction waiting on the bus
  typedef struct packed {
    logic        load;
    logic [31:0] pc;
    logic [31:0] insn;
    logic [4:0]  rd;
    logic [2:0]  funct3;
    logic [31:0] address;
    logic [31:0] wdata;
    logic [3:0]  wstrb;
  } pending_t;

  // Instruction memory
  logic [31:0] imem[logic [29:0]];

  // Architectural state
  logic [31:0] pc_q;
  logic [31:0] insn_q;
  logic [31:0] regs_q[32];
  logic [31:0] mstatus_q;
  logic [31:0] mtvec_q;
  logic [31:0] mscratch_q;
  logic [31:0] mepc_q;
  logic [31:0] mcause_q;

  // Control state
  logic halted_q;
  logic halt_pending_q;
  logic inflight_q;
  logic aw_pending_q;
  logic w_pending_q;
  logic ar_pending_q;
  pending_t pending_q;
  int unsigned reads_owed_q;
  int unsigned writes_owed_q;
  srr_commit_t commit_q;
  logic parity_q;

  // Registers flipped since their last write, bit 0 for the PC; a read of one raises parity
  logic [31:0] corrupt_q;
  logic pending_corrupt_q;

  // Counters and hooks visible to tests
  longint unsigned retired;
  int unsigned protocol_errors;
  int unsigned bus_errors;
  int unsigned load_errors;
  bit trace_enable;
  int unsigned flip_register_requests;
  int unsigned flip_register_done;
  int unsigned flip_register_index;
  logic [31:0] flip_register_mask;
  logic flip_register_repair;
  int unsigned flip_commit_requests;
  int unsigned flip_commit_done;
  logic [CommitWidth-1:0] flip_commit_mask;
  bit flip_commit_unprotected;
  int unsigned parity_requests;
  int unsigned parity_done;
  bit parity_hold;
  int unsigned parity_raised;

  // Response readys held low by a test, and a write presented by a test
  int unsigned r_hold_requests;
  int unsigned r_hold_done;
  int unsigned r_hold_length;
  int unsigned b_hold_requests;
  int unsigned b_hold_done;
  int unsigned b_hold_length;
  int unsigned inject_requests;
  int unsigned inject_done;
  srr_axi_ax_t inject_aw_request;
  srr_axi_w_t inject_w_request;

  // Readys held low until the next abort or restart, from the halt request or at once
  int unsigned owed_hold_requests;
  int unsigned owed_hold_done;
  bit owed_hold_write;
  bit owed_hold_read;
  bit owed_hold_at_halt;

  // AWID and ARID from PC bits 5:2 instead of 0, so that neighbouring accesses differ in ID
  bit ids_from_pc;

  // Ready hold and injected write state
  logic r_hold_q;
  logic b_hold_q;
  int unsigned r_hold_cycles_q;
  int unsigned b_hold_cycles_q;
  int unsigned r_hold_length_q;
  int unsigned b_hold_length_q;
  logic inject_aw_valid_q;
  logic inject_w_valid_q;
  srr_axi_ax_t inject_aw_q;
  srr_axi_w_t inject_w_q;

  // Owed-response hold: armed, holding, and the readys it holds
  logic owed_armed_q;
  logic owed_holding_q;
  logic owed_write_q;
  logic owed_read_q;

  // Combinational view of the current cycle
  exec_t exec;
  logic issue;
  logic aw_handshake;
  logic w_handshake;
  logic ar_handshake;
  logic r_handshake;
  logic b_handshake;
  logic aw_left;
  logic w_left;
  logic ar_left;
  logic retire;
  logic retire_taken;
  srr_commit_t retire_record;
  logic retire_load_fault;
  logic load_takes_r;
  logic retire_corrupt;
  logic inject_ready;
  logic owed_hold;

  initial begin
    trace_enable = $test$plusargs("trace");
    parity_hold = 1'b0;
    flip_commit_unprotected = 1'b0;
    ids_from_pc = 1'b0;
  end

  // Fetch from the instruction memory; a missing word reads as an illegal instruction
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] fetch(logic [31:0] address);
    if (imem.exists(address[31:2])) begin
      return imem[address[31:2]];
    end
    return 32'h0000_0000;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [AxiIdWidth-1:0] request_id(logic [31:0] pc);
    return ids_from_pc ? pc[AxiIdWidth+1:2] : '0;
  endfunction

  function automatic logic [31:0] read_register(logic [4:0] index);
    if (index == 5'd0) begin
      return 32'h0000_0000;
    end
    return regs_q[index];
  endfunction

  // Source registers that an instruction reads
  function automatic logic [31:0] source_registers(logic [31:0] insn);
    logic [31:0] sources;
    logic rs1_read;
    logic rs2_read;
    rs1_read = insn[6:0] inside {OpJalr, OpBranch, OpLoad, OpStore, OpImm, OpReg} ||
        (insn[6:0] == OpSystem && insn[13:12] != 2'b00 && !insn[14]);
    rs2_read = insn[6:0] inside {OpBranch, OpStore, OpReg};
    sources = '0;
    if (rs1_read) begin
      sources[insn[19:15]] = 1'b1;
    end
    if (rs2_read) begin
      sources[insn[24:20]] = 1'b1;
    end
    sources[0] = 1'b0;
    return sources;
  endfunction

  // An instruction reads a flipped register or was fetched through a flipped PC
  function automatic logic reads_corrupt(logic [31:0] insn);
    return corrupt_q[0] || ((source_registers(insn) & corrupt_q) != '0);
  endfunction

  // Memory instruction held on the bus until its handshakes or its response
  function automatic pending_t pending_from(exec_t result);
    return
    '{
        load: result.load,
        pc: pc_q,
        insn: insn_q,
        rd: result.rd,
        funct3: result.funct3,
        address: result.address,
        wdata: result.wdata,
        wstrb: result.wstrb
    }
    ;
  endfunction

  function automatic logic csr_known(logic [11:0] address);
    return address inside {CsrMstatus, CsrMtvec, CsrMscratch, CsrMepc, CsrMcause, CsrMhartid};
  endfunction

  function automatic logic [31:0] read_csr(logic [11:0] address);
    case (address)
      CsrMstatus:  return mstatus_q;
      CsrMtvec:    return mtvec_q;
      CsrMscratch: return mscratch_q;
      CsrMepc:     return mepc_q;
      CsrMcause:   return mcause_q;
      CsrMhartid:  return HartId;
      default:     return 32'h0000_0000;
    endcase
  endfunction

  // Signed division with the RISC-V results for division by zero and overflow
  function automatic logic [31:0] divide(logic [31:0] a, logic [31:0] b, logic [2:0] funct3);
    logic signed [31:0] sa;
    logic signed [31:0] sb;
    sa = a;
    sb = b;
    case (funct3)
      3'b100: begin
        if (b == 32'd0) return 32'hFFFF_FFFF;
        if (a == 32'h8000_0000 && b == 32'hFFFF_FFFF) return 32'h8000_0000;
        return 32'(sa / sb);
      end
      3'b101: begin
        if (b == 32'd0) return 32'hFFFF_FFFF;
        return a / b;
      end
      3'b110: begin
        if (b == 32'd0) return a;
        if (a == 32'h8000_0000 && b == 32'hFFFF_FFFF) return 32'h0000_0000;
        return 32'(sa % sb);
      end
      default: begin
        if (b == 32'd0) return a;
        return a % b;
      end
    endcase
  endfunction

  function automatic logic [31:0] multiply(logic [31:0] a, logic [31:0] b, logic [2:0] funct3);
    logic [63:0] product;
    case (funct3)
      3'b000:  product = {32'd0, a} * {32'd0, b};
      3'b001:  product = {{32{a[31]}}, a} * {{32{b[31]}}, b};
      3'b010:  product = {{32{a[31]}}, a} * {32'd0, b};
      default: product = {32'd0, a} * {32'd0, b};
    endcase
    return (funct3 == 3'b000) ? product[31:0] : product[63:32];
  endfunction

  function automatic logic [31:0] alu(logic [31:0] a, logic [31:0] b, logic [2:0] funct3,
                                      logic alternate);
    case (funct3)
      3'b000:  return alternate ? a - b : a + b;
      3'b001:  return a << b[4:0];
      3'b010:  return ($signed(a) < $signed(b)) ? 32'd1 : 32'd0;
      3'b011:  return (a < b) ? 32'd1 : 32'd0;
      3'b100:  return a ^ b;
      3'b101:  return alternate ? 32'($signed(a) >>> b[4:0]) : a >> b[4:0];
      3'b110:  return a | b;
      default: return a & b;
    endcase
  endfunction

  // Extract and extend a load result from the bus word
  function automatic logic [31:0] load_value(logic [2:0] funct3, logic [1:0] offset,
                                             logic [31:0] word);
    logic [31:0] shifted;
    shifted = word >> (8 * offset);
    case (funct3)
      3'b000:  return {{24{shifted[7]}}, shifted[7:0]};
      3'b001:  return {{16{shifted[15]}}, shifted[15:0]};
      3'b100:  return {24'd0, shifted[7:0]};
      3'b101:  return {16'd0, shifted[15:0]};
      default: return shifted;
    endcase
  endfunction

  function automatic exec_t execute(logic [31:0] pc, logic [31:0] insn);
    exec_t        result;
    logic  [ 6:0] opcode;
    logic  [ 2:0] funct3;
    logic  [ 6:0] funct7;
    logic  [31:0] rs1_value;
    logic  [31:0] rs2_value;
    logic  [31:0] imm_i;
    logic  [31:0] imm_s;
    logic  [31:0] imm_b;
    logic  [31:0] imm_u;
    logic  [31:0] imm_j;
    logic  [31:0] csr_old;
    logic  [31:0] csr_operand;
    logic         taken;
    logic         illegal;

    result = '0;
    opcode = insn[6:0];
    funct3 = insn[14:12];
    funct7 = insn[31:25];
    rs1_value = read_register(insn[19:15]);
    rs2_value = read_register(insn[24:20]);
    imm_i = {{20{insn[31]}}, insn[31:20]};
    imm_s = {{20{insn[31]}}, insn[31:25], insn[11:7]};
    imm_b = {{19{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
    imm_u = {insn[31:12], 12'd0};
    imm_j = {{11{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
    illegal = 1'b0;
    result.rd = insn[11:7];
    result.next_pc = pc + 32'd4;
    result.funct3 = funct3;

    case (opcode)
      OpLui: begin
        result.rd_write = 1'b1;
        result.rd_value = imm_u;
      end
      OpAuipc: begin
        result.rd_write = 1'b1;
        result.rd_value = pc + imm_u;
      end
      OpJal: begin
        result.rd_write = 1'b1;
        result.rd_value = pc + 32'd4;
        result.next_pc  = pc + imm_j;
      end
      OpJalr: begin
        illegal = (funct3 != 3'b000);
        result.rd_write = 1'b1;
        result.rd_value = pc + 32'd4;
        result.next_pc = (rs1_value + imm_i) & 32'hFFFF_FFFE;
      end
      OpBranch: begin
        case (funct3)
          3'b000: taken = (rs1_value == rs2_value);
          3'b001: taken = (rs1_value != rs2_value);
          3'b100: taken = ($signed(rs1_value) < $signed(rs2_value));
          3'b101: taken = ($signed(rs1_value) >= $signed(rs2_value));
          3'b110: taken = (rs1_value < rs2_value);
          3'b111: taken = (rs1_value >= rs2_value);
          default: begin
            taken   = 1'b0;
            illegal = 1'b1;
          end
        endcase
        if (taken) begin
          result.next_pc = pc + imm_b;
        end
      end
      OpLoad: begin
        result.address = rs1_value + imm_i;
        case (funct3)
          3'b000, 3'b100: result.load = 1'b1;
          3'b001, 3'b101: begin
            result.load  = !result.address[0];
            result.trap  = result.address[0];
            result.cause = CauseLoadMisaligned;
          end
          3'b010: begin
            result.load  = (result.address[1:0] == 2'b00);
            result.trap  = (result.address[1:0] != 2'b00);
            result.cause = CauseLoadMisaligned;
          end
          default: illegal = 1'b1;
        endcase
      end
      OpStore: begin
        result.address = rs1_value + imm_s;
        case (funct3)
          3'b000: begin
            result.store = 1'b1;
            result.wstrb = 4'b0001 << result.address[1:0];
          end
          3'b001: begin
            result.store = !result.address[0];
            result.trap  = result.address[0];
            result.cause = CauseStoreMisaligned;
            result.wstrb = 4'b0011 << result.address[1:0];
          end
          3'b010: begin
            result.store = (result.address[1:0] == 2'b00);
            result.trap  = (result.address[1:0] != 2'b00);
            result.cause = CauseStoreMisaligned;
            result.wstrb = 4'b1111;
          end
          default: illegal = 1'b1;
        endcase
        result.wdata = rs2_value << (8 * result.address[1:0]);
      end
      OpImm: begin
        result.rd_write = 1'b1;
        if (funct3 == 3'b001) begin
          illegal = (funct7 != 7'b0000000);
        end else if (funct3 == 3'b101) begin
          illegal = (funct7 != 7'b0000000) && (funct7 != 7'b0100000);
        end
        result.rd_value = alu(rs1_value, imm_i, funct3, (funct3 == 3'b101) && insn[30]);
      end
      OpReg: begin
        result.rd_write = 1'b1;
        if (funct7 == 7'b0000001) begin
          result.rd_value = funct3[2] ? divide(rs1_value, rs2_value, funct3) :
              multiply(rs1_value, rs2_value, funct3);
        end else if (funct7 == 7'b0000000 ||
                     (funct7 == 7'b0100000 && (funct3 == 3'b000 || funct3 == 3'b101))) begin
          result.rd_value = alu(rs1_value, rs2_value, funct3, insn[30]);
        end else begin
          illegal = 1'b1;
        end
      end
      OpMiscMem: begin
        // Fences have nothing to order in this core
      end
      OpSystem: begin
        if (funct3 == 3'b000) begin
          case (insn[31:7])
            25'h0000000: begin
              result.trap  = 1'b1;
              result.cause = CauseEcall;
            end
            25'h0002000: begin
              result.trap  = 1'b1;
              result.cause = CauseBreakpoint;
            end
            25'h0604000: begin
              result.mret = 1'b1;
              result.next_pc = mepc_q;
            end
            25'h020A000: begin
              // wfi retires as a no-op
            end
            default: illegal = 1'b1;
          endcase
        end else if (funct3 == 3'b100) begin
          illegal = 1'b1;
        end else begin
          result.csr_address = insn[31:20];
          csr_old = read_csr(result.csr_address);
          csr_operand = funct3[2] ? {27'd0, insn[19:15]} : rs1_value;
          case (funct3[1:0])
            2'b01: begin
              result.csr_write = 1'b1;
              result.csr_value = csr_operand;
            end
            2'b10: begin
              result.csr_write = (insn[19:15] != 5'd0);
              result.csr_value = csr_old | csr_operand;
            end
            default: begin
              result.csr_write = (insn[19:15] != 5'd0);
              result.csr_value = csr_old & ~csr_operand;
            end
          endcase
          illegal = !csr_known(result.csr_address) ||
              (result.csr_write && result.csr_address == CsrMhartid);
          result.rd_write = 1'b1;
          result.rd_value = csr_old;
        end
      end
      default: illegal = 1'b1;
    endcase

    // Turn an illegal encoding into a trap with no side effect
    if (illegal) begin
      result.trap  = 1'b1;
      result.cause = CauseIllegal;
    end
    if (result.trap) begin
      result.load      = 1'b0;
      result.store     = 1'b0;
      result.mret      = 1'b0;
      result.csr_write = 1'b0;
      result.rd_write  = 1'b0;
      result.next_pc   = {mtvec_q[31:2], 2'b00};
    end
    if (result.rd == 5'd0) begin
      result.rd_write = 1'b0;
    end
    return result;
  endfunction

  // Present the current instruction or the pending request on the bus
  always_comb begin
    exec = execute(pc_q, insn_q);
    issue = !halted_q && !inflight_q && !aw_pending_q && !w_pending_q && !ar_pending_q;
    issue = issue && !inject_aw_valid_q && !inject_w_valid_q;

    // The owed-response hold starts in the cycle of the halt request and ends in the cycle of an
    // abort or restart, so that in lockstep both cores raise their readys together at the abort
    owed_hold = (owed_holding_q || (owed_armed_q && restore_i.halt)) && !restore_i.abort &&
        !restore_i.restart;

    axi_req_o = '0;
    axi_req_o.b_ready = !b_hold_q && !(owed_hold && owed_write_q);
    axi_req_o.r_ready = !r_hold_q && !(owed_hold && owed_read_q);
    axi_req_o.aw.burst = AxiBurstIncr;
    axi_req_o.ar.burst = AxiBurstIncr;
    if (issue && exec.store) begin
      axi_req_o.aw_valid = 1'b1;
      axi_req_o.aw.id    = request_id(pc_q);
      axi_req_o.aw.addr  = exec.address;
      axi_req_o.aw.size  = {1'b0, exec.funct3[1:0]};
      axi_req_o.w_valid  = 1'b1;
      axi_req_o.w.data   = exec.wdata;
      axi_req_o.w.strb   = exec.wstrb;
      axi_req_o.w.last   = 1'b1;
    end
    if (issue && exec.load) begin
      axi_req_o.ar_valid = 1'b1;
      axi_req_o.ar.id    = request_id(pc_q);
      axi_req_o.ar.addr  = exec.address;
      axi_req_o.ar.size  = {1'b0, exec.funct3[1:0]};
    end
    if (aw_pending_q) begin
      axi_req_o.aw_valid = 1'b1;
      axi_req_o.aw.id    = request_id(pending_q.pc);
      axi_req_o.aw.addr  = pending_q.address;
      axi_req_o.aw.size  = {1'b0, pending_q.funct3[1:0]};
    end
    if (w_pending_q) begin
      axi_req_o.w_valid = 1'b1;
      axi_req_o.w.data  = pending_q.wdata;
      axi_req_o.w.strb  = pending_q.wstrb;
      axi_req_o.w.last  = 1'b1;
    end
    if (ar_pending_q) begin
      axi_req_o.ar_valid = 1'b1;
      axi_req_o.ar.id    = request_id(pending_q.pc);
      axi_req_o.ar.addr  = pending_q.address;
      axi_req_o.ar.size  = {1'b0, pending_q.funct3[1:0]};
    end
    if (inject_aw_valid_q) begin
      axi_req_o.aw_valid = 1'b1;
      axi_req_o.aw       = inject_aw_q;
    end
    if (inject_w_valid_q) begin
      axi_req_o.w_valid = 1'b1;
      axi_req_o.w       = inject_w_q;
    end

    aw_handshake = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
    w_handshake  = axi_req_o.w_valid && axi_rsp_i.w_ready;
    ar_handshake = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
    r_handshake  = axi_rsp_i.r_valid && axi_req_o.r_ready;
    b_handshake  = axi_rsp_i.b_valid && axi_req_o.b_ready;
    aw_left      = axi_req_o.aw_valid && !axi_rsp_i.aw_ready;
    w_left       = axi_req_o.w_valid && !axi_rsp_i.w_ready;
    ar_left      = axi_req_o.ar_valid && !axi_rsp_i.ar_ready;
  end

  // Decide what retires at this edge
  always_comb begin
    retire = 1'b0;
    retire_load_fault = 1'b0;
    retire_record = '0;
    // The R of the load in flight is the last one owed, since reads return in order
    load_takes_r = inflight_q && pending_q.load && !ar_pending_q && r_handshake &&
        (reads_owed_q == 32'd1);

    if (issue && !exec.load && !(exec.store && (aw_left || w_left))) begin
      retire = 1'b1;
      retire_record.pc = pc_q;
      retire_record.insn = insn_q;
      retire_record.next_pc = exec.next_pc;
      retire_record.trap = exec.trap;
      if (exec.rd_write) begin
        retire_record.rd = exec.rd;
        retire_record.rd_value = exec.rd_value;
      end
      if (exec.store) begin
        retire_record.store_valid = 1'b1;
        retire_record.store_addr  = exec.address;
        retire_record.store_data  = exec.wdata;
        retire_record.store_strb  = exec.wstrb;
      end
    end else if (inflight_q && !pending_q.load && !aw_left && !w_left) begin
      retire = 1'b1;
      retire_record.pc = pending_q.pc;
      retire_record.insn = pending_q.insn;
      retire_record.next_pc = pending_q.pc + 32'd4;
      retire_record.store_valid = 1'b1;
      retire_record.store_addr = pending_q.address;
      retire_record.store_data = pending_q.wdata;
      retire_record.store_strb = pending_q.wstrb;
    end else if (load_takes_r) begin
      retire = 1'b1;
      retire_record.pc = pending_q.pc;
      retire_record.insn = pending_q.insn;
      if (axi_rsp_i.r.resp[1]) begin
        retire_load_fault = 1'b1;
        retire_record.trap = 1'b1;
        retire_record.next_pc = {mtvec_q[31:2], 2'b00};
      end else begin
        retire_record.next_pc = pending_q.pc + 32'd4;
        if (pending_q.rd != 5'd0) begin
          retire_record.rd = pending_q.rd;
          retire_record.rd_value =
              load_value(pending_q.funct3, pending_q.address[1:0], axi_rsp_i.r.data);
        end
      end
    end
    retire_record.valid = retire;
    retire_corrupt = 1'b0;
    if (retire) begin
      retire_corrupt = (issue && !exec.load) ? reads_corrupt(insn_q) : pending_corrupt_q;
    end

    // Abort and restart take the edge, so nothing retires at it
    retire_taken = retire && !restore_i.abort && !restore_i.restart;

    // A test write goes out after an instruction that retires alone, with no write response owed
    inject_ready = retire_taken && issue && !exec.load && !exec.store && !restore_i.halt &&
        !halt_pending_q && writes_owed_q == 32'(b_handshake && writes_owed_q != 0);
  end

  // Core state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_q   <= '0;
      insn_q <= '0;
      for (int index = 0; index < 32; index++) begin
        regs_q[index] <= '0;
      end
      mstatus_q <= MstatusMpp;
      mtvec_q <= '0;
      mscratch_q <= '0;
      mepc_q <= '0;
      mcause_q <= '0;
      halted_q <= 1'b1;
      halt_pending_q <= 1'b0;
      inflight_q <= 1'b0;
      aw_pending_q <= 1'b0;
      w_pending_q <= 1'b0;
      ar_pending_q <= 1'b0;
      pending_q <= '0;
      reads_owed_q <= '0;
      writes_owed_q <= '0;
      commit_q <= '0;
      parity_q <= 1'b0;
      corrupt_q <= '0;
      pending_corrupt_q <= 1'b0;
      r_hold_q <= 1'b0;
      b_hold_q <= 1'b0;
      r_hold_cycles_q <= '0;
      b_hold_cycles_q <= '0;
      r_hold_length_q <= '0;
      b_hold_length_q <= '0;
      inject_aw_valid_q <= 1'b0;
      inject_w_valid_q <= 1'b0;
      inject_aw_q <= '0;
      inject_w_q <= '0;
      owed_armed_q <= 1'b0;
      owed_holding_q <= 1'b0;
      owed_write_q <= 1'b0;
      owed_read_q <= 1'b0;
    end else begin
      commit_q <= '0;
      parity_q <= 1'b0;

      // Count responses owed
      reads_owed_q <= reads_owed_q + 32'(ar_handshake) - 32'(r_handshake && reads_owed_q != 0);
      writes_owed_q <= writes_owed_q + 32'(aw_handshake) - 32'(b_handshake && writes_owed_q != 0);

      // Clear pending channels that complete at this edge
      if (aw_pending_q && aw_handshake) begin
        aw_pending_q <= 1'b0;
      end
      if (w_pending_q && w_handshake) begin
        w_pending_q <= 1'b0;
      end
      if (ar_pending_q && ar_handshake) begin
        ar_pending_q <= 1'b0;
      end

      // Injected write: both channels from the edge after its instruction until their handshakes
      if (inject_aw_valid_q && aw_handshake) begin
        inject_aw_valid_q <= 1'b0;
      end
      if (inject_w_valid_q && w_handshake) begin
        inject_w_valid_q <= 1'b0;
      end
      if (inject_requests != inject_done && inject_ready) begin
        inject_aw_valid_q <= 1'b1;
        inject_w_valid_q <= 1'b1;
        inject_aw_q <= inject_aw_request;
        inject_w_q <= inject_w_request;
      end

      // Ready holds: low from the edge after the request until a beat has waited the chosen cycles
      if (r_hold_q) begin
        if (axi_rsp_i.r_valid) begin
          r_hold_cycles_q <= r_hold_cycles_q + 1;
          if (r_hold_cycles_q + 1 >= r_hold_length_q) begin
            r_hold_q <= 1'b0;
          end
        end
      end else if (r_hold_requests != r_hold_done) begin
        r_hold_q <= 1'b1;
        r_hold_cycles_q <= '0;
        r_hold_length_q <= r_hold_length;
      end
      if (b_hold_q) begin
        if (axi_rsp_i.b_valid) begin
          b_hold_cycles_q <= b_hold_cycles_q + 1;
          if (b_hold_cycles_q + 1 >= b_hold_length_q) begin
            b_hold_q <= 1'b0;
          end
        end
      end else if (b_hold_requests != b_hold_done) begin
        b_hold_q <= 1'b1;
        b_hold_cycles_q <= '0;
        b_hold_length_q <= b_hold_length;
      end

      // Owed-response hold: armed by a test, held from the halt request, ended by abort or restart
      if (restore_i.abort || restore_i.restart) begin
        owed_armed_q   <= 1'b0;
        owed_holding_q <= 1'b0;
      end else if (owed_armed_q && restore_i.halt) begin
        owed_armed_q   <= 1'b0;
        owed_holding_q <= 1'b1;
      end else if (owed_hold_requests != owed_hold_done) begin
        owed_armed_q   <= owed_hold_at_halt;
        owed_holding_q <= !owed_hold_at_halt;
        owed_write_q   <= owed_hold_write;
        owed_read_q    <= owed_hold_read;
      end

      // Latch a halt request until the core stops
      if (restore_i.halt && !halted_q) begin
        halt_pending_q <= 1'b1;
      end

      if (restore_i.restart) begin
        // Restart wins over everything else in its cycle
        pc_q <= restore_i.restart_pc;
        insn_q <= fetch(restore_i.restart_pc);
        corrupt_q[0] <= 1'b0;
        halted_q <= 1'b0;
        halt_pending_q <= 1'b0;
        inflight_q <= 1'b0;
      end else if (restore_i.abort) begin
        // Abandon the instruction in flight; presented requests stay until their handshake
        halted_q <= 1'b1;
        halt_pending_q <= 1'b0;
        inflight_q <= 1'b0;
        if (issue && (exec.load || exec.store)) begin
          aw_pending_q <= aw_left;
          w_pending_q <= w_left;
          ar_pending_q <= ar_left;
          pending_q <= pending_from(exec);
        end
      end else begin
        if (issue && (exec.load || (exec.store && (aw_left || w_left)))) begin
          // Memory instruction waits on the bus
          inflight_q <= 1'b1;
          aw_pending_q <= aw_left;
          w_pending_q <= w_left;
          ar_pending_q <= ar_left;
          pending_q <= pending_from(exec);
          pending_corrupt_q <= reads_corrupt(insn_q);
        end

        if (retire) begin
          commit_q <= retire_record;
          parity_q <= retire_corrupt;
          inflight_q <= 1'b0;
          pc_q <= retire_record.next_pc;
          insn_q <= fetch(retire_record.next_pc);
          corrupt_q[0] <= 1'b0;
          if (retire_record.rd != 5'd0) begin
            regs_q[retire_record.rd] <= retire_record.rd_value;
            corrupt_q[retire_record.rd] <= 1'b0;
          end

          // Trap and CSR side effects
          if (retire_record.trap) begin
            mepc_q <= retire_record.pc;
            mcause_q <= retire_load_fault ? CauseLoadFault : exec.cause;
            mstatus_q <= (mstatus_q & ~(32'd1 << MstatusMie) & ~(32'd1 << MstatusMpie)) |
                ({31'd0, mstatus_q[MstatusMie]} << MstatusMpie) | MstatusMpp;
          end else if (issue && exec.mret) begin
            mstatus_q <= (mstatus_q & ~(32'd1 << MstatusMie)) |
                ({31'd0, mstatus_q[MstatusMpie]} << MstatusMie) | (32'd1 << MstatusMpie) |
                MstatusMpp;
          end else if (issue && exec.csr_write) begin
            case (exec.csr_address)
              CsrMstatus: mstatus_q <= (exec.csr_value & 32'h0000_0088) | MstatusMpp;
              CsrMtvec: mtvec_q <= {exec.csr_value[31:2], 2'b00};
              CsrMscratch: mscratch_q <= exec.csr_value;
              CsrMepc: mepc_q <= {exec.csr_value[31:2], 2'b00};
              CsrMcause: mcause_q <= exec.csr_value;
              default: ;
            endcase
          end

          // Stop at the boundary after a halt request
          if (halt_pending_q || restore_i.halt) begin
            halted_q <= 1'b1;
            halt_pending_q <= 1'b0;
          end
        end else if (halted_q == 1'b0 && !inflight_q && (halt_pending_q || restore_i.halt) &&
                     !(issue && (exec.load || exec.store))) begin
          halted_q <= 1'b1;
          halt_pending_q <= 1'b0;
        end
      end

      // Restore beats write registers; index 0 is the PC
      if (restore_i.beat_valid) begin
        if (restore_i.beat_index_a == 5'd0) begin
          if (!restore_i.restart) begin
            pc_q   <= restore_i.beat_value_a;
            insn_q <= fetch(restore_i.beat_value_a);
          end
        end else begin
          regs_q[restore_i.beat_index_a] <= restore_i.beat_value_a;
        end
        corrupt_q[restore_i.beat_index_a] <= 1'b0;
        if (restore_i.beat_index_b == 5'd0) begin
          if (!restore_i.restart) begin
            pc_q   <= restore_i.beat_value_b;
            insn_q <= fetch(restore_i.beat_value_b);
          end
        end else begin
          regs_q[restore_i.beat_index_b] <= restore_i.beat_value_b;
        end
        corrupt_q[restore_i.beat_index_b] <= 1'b0;
      end

      // Upset hooks
      if (flip_register_requests != flip_register_done) begin
        if (flip_register_index == 0) begin
          pc_q   <= (retire_taken ? retire_record.next_pc : pc_q) ^ flip_register_mask;
          insn_q <= fetch((retire_taken ? retire_record.next_pc : pc_q) ^ flip_register_mask);
        end else begin
          // Flip the value the register holds after this edge
          regs_q[flip_register_index] <=
              ((retire_taken && retire_record.rd == 5'(flip_register_index)) ?
               retire_record.rd_value : regs_q[flip_register_index]) ^ flip_register_mask;
        end
        corrupt_q[flip_register_index] <= !flip_register_repair;
      end
      // The commit stage is parity protected, so a flipped record comes with the parity error
      if (retire_taken && flip_commit_requests != flip_commit_done) begin
        commit_q <= retire_record ^ flip_commit_mask;
        if (!flip_commit_unprotected) begin
          parity_q <= 1'b1;
        end
      end
      if (parity_requests != parity_done || parity_hold) begin
        parity_q <= 1'b1;
      end
    end
  end

  // Bookkeeping outside the architectural state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retired <= 0;
      parity_raised <= 0;
    end else begin
      if (retire_taken) begin
        retired <= retired + 1;
        if (trace_enable) begin
          $display("[%0t] core%0d pc %08x insn %08x rd x%0d %08x%s%s", $time, HartId,
                   retire_record.pc, retire_record.insn, retire_record.rd, retire_record.rd_value,
                   retire_record.store_valid ? " store" : "", retire_record.trap ? " trap" : "");
        end
      end
      if (flip_register_requests != flip_register_done) begin
        flip_register_done <= flip_register_requests;
      end
      if (retire_taken && flip_commit_requests != flip_commit_done) begin
        flip_commit_done <= flip_commit_requests;
      end
      if (parity_requests != parity_done) begin
        parity_done <= parity_requests;
      end
      if (inject_requests != inject_done && inject_ready) begin
        inject_done <= inject_requests;
      end
      if (!r_hold_q && r_hold_requests != r_hold_done) begin
        r_hold_done <= r_hold_requests;
      end
      if (!b_hold_q && b_hold_requests != b_hold_done) begin
        b_hold_done <= b_hold_requests;
      end
      if (owed_hold_requests != owed_hold_done && !restore_i.abort && !restore_i.restart &&
          !(owed_armed_q && restore_i.halt)) begin
        owed_hold_done <= owed_hold_requests;
      end
      if (parity_error_o) begin
        parity_raised <= parity_raised + 1;
      end
    end
  end

  // Protocol checks on the responses and the restore port; the counts survive reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
    end else begin
      if (r_handshake && reads_owed_q == 0) begin
        protocol_errors <= protocol_errors + 1;
        $display("[%0t] ERROR: core%0d R with no read outstanding", $time, HartId);
      end
      if (b_handshake && writes_owed_q == 0) begin
        protocol_errors <= protocol_errors + 1;
        $display("[%0t] ERROR: core%0d B with no write outstanding", $time, HartId);
      end
      if (b_handshake && axi_rsp_i.b.resp != AxiRespOkay) begin
        bus_errors <= bus_errors + 1;
      end
      if (restore_i.restart && (reads_owed_q != 32'(r_handshake) ||
                                writes_owed_q != 32'(b_handshake) ||
                                aw_pending_q || w_pending_q || ar_pending_q ||
                                inject_aw_valid_q || inject_w_valid_q)) begin
        protocol_errors <= protocol_errors + 1;
        $display("[%0t] ERROR: core%0d restarted with %0d reads and %0d writes owed", $time,
                 HartId, reads_owed_q, writes_owed_q);
      end
      if (restore_i.beat_valid && !halted_q) begin
        protocol_errors <= protocol_errors + 1;
        $display("[%0t] ERROR: core%0d restore beat while running", $time, HartId);
      end
    end
  end

  assign commit_o = commit_q;
  assign parity_error_o = parity_q;
  assign halted_o = halted_q;

  // Load the instruction memory
  task automatic load_hex(input string file);
    logic [39:0] bytes[$];
    logic [31:0] address;
    logic [31:0] word;
    int count;
    count = srr_tb_pkg::read_hex(file, bytes);
    if (count < 0) begin
      $display("ERROR: core%0d cannot read %s", HartId, file);
      load_errors++;
      return;
    end
    imem.delete();
    foreach (bytes[index]) begin
      address = bytes[index][39:8];
      word = imem.exists(address[31:2]) ? imem[address[31:2]] : 32'h0000_0000;
      word[8*address[1:0]+:8] = bytes[index][7:0];
      imem[address[31:2]] = word;
    end
  endtask

  function automatic logic [31:0] get_register(int index);
    if (index == 0) begin
      return pc_q;
    end
    return regs_q[index];
  endfunction

  function automatic logic is_halted();
    return halted_q;
  endfunction

  task automatic flip_register(input int index, input int bit_index);
    flip_register_bits(index, 32'd1 << bit_index);
  endtask

  // Flip the set bits of a register at the next edge (index 0 flips the PC)
  task automatic flip_register_bits(input int index, input logic [31:0] mask);
    flip_register_index  = index;
    flip_register_mask   = mask;
    flip_register_repair = 1'b0;
    flip_register_requests++;
  endtask

  // Flip the bits back and clear the flipped mark, as if the upset had not happened
  task automatic repair_register_bits(input int index, input logic [31:0] mask);
    flip_register_index  = index;
    flip_register_mask   = mask;
    flip_register_repair = 1'b1;
    flip_register_requests++;
  endtask

  task automatic flip_commit(input int bit_index);
    flip_commit_bits(CommitWidth'(1) << bit_index);
  endtask

  // Flip the set bits of the next valid commit record
  task automatic flip_commit_bits(input logic [CommitWidth-1:0] mask);
    flip_commit_mask = mask;
    flip_commit_unprotected = 1'b0;
    flip_commit_requests++;
  endtask

  // Flip the set bits of the next valid record on its way out, past the parity check, so that
  // only the lockstep compare can see it
  task automatic flip_commit_output(input logic [CommitWidth-1:0] mask);
    flip_commit_mask = mask;
    flip_commit_unprotected = 1'b1;
    flip_commit_requests++;
  endtask

  function automatic logic register_corrupt(int index);
    return corrupt_q[index];
  endfunction

  function automatic logic flips_pending();
    return flip_register_requests != flip_register_done || flip_commit_requests != flip_commit_done;
  endfunction

  task automatic raise_parity_error();
    parity_requests++;
  endtask

  // Keep the parity-error output high from the next edge on, as a persistent fault would
  task automatic hold_parity_error(input bit hold);
    parity_hold = hold;
  endtask

  // Hold RREADY low from the next edge until the next R beat has been presented for `cycles`
  // cycles, so that the beat is taken in the cycle after
  task automatic hold_read_ready(input int unsigned cycles);
    r_hold_length = cycles;
    r_hold_requests++;
  endtask

  // Hold BREADY low the same way for the next B beat
  task automatic hold_write_ready(input int unsigned cycles);
    b_hold_length = cycles;
    b_hold_requests++;
  endtask

  // Hold BREADY, RREADY or both low until the next abort or restart of this core. With at_halt
  // set the hold starts in the cycle in which halt is next high, otherwise at the next edge.
  task automatic hold_ready_until_abort(input bit write_side, input bit read_side,
                                        input bit at_halt);
    owed_hold_write   = write_side;
    owed_hold_read    = read_side;
    owed_hold_at_halt = at_halt;
    owed_hold_requests++;
  endtask

  function automatic logic owed_hold_active();
    return owed_hold;
  endfunction

  // Present one single-beat write of its own, with no commit record, after the next instruction
  // that retires alone while no write response is owed; it stays presented until its handshakes
  task automatic inject_write(input logic [31:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input logic [2:0] size);
    inject_aw_request       = '0;
    inject_aw_request.addr  = addr;
    inject_aw_request.size  = size;
    inject_aw_request.burst = AxiBurstIncr;
    inject_w_request.data   = data;
    inject_w_request.strb   = strb;
    inject_w_request.last   = 1'b1;
    inject_requests++;
  endtask

endmodule
