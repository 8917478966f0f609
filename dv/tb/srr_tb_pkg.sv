// Testbench constants and register map

package srr_tb_pkg;

  // Address map
  localparam logic [31:0] ProgramBase0 = 32'h8000_0000;
  localparam logic [31:0] ProgramBase1 = 32'h8010_0000;
  localparam logic [31:0] ProgramWindowSize = 32'h0010_0000;
  localparam logic [31:0] DeviceBase = 32'h4000_0000;
  localparam logic [31:0] DeviceSize = 32'h0000_1000;

  // Peripheral register offsets
  localparam logic [11:0] PeriphFifo = 12'h000;
  localparam logic [11:0] PeriphEvents = 12'h004;
  localparam logic [11:0] PeriphSequence = 12'h008;
  localparam logic [11:0] PeriphScratch = 12'h00C;

  // Register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegCommand = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegInterval = 12'h010;
  localparam logic [11:0] RegWatermark = 12'h014;
  localparam logic [11:0] RegRetryLimit = 12'h018;
  localparam logic [11:0] RegOccupancy = 12'h01C;
  localparam logic [11:0] RegBootAddr0 = 12'h020;
  localparam logic [11:0] RegBootAddr1 = 12'h024;
  localparam logic [11:0] RegRegionBase0 = 12'h040;
  localparam logic [11:0] RegRegionSize0 = 12'h044;
  localparam logic [11:0] RegRegionStride = 12'h008;
  localparam logic [11:0] RegErrInfo = 12'h080;
  localparam logic [11:0] RegErrAddr = 12'h084;
  localparam logic [11:0] RegErrCount = 12'h088;
  localparam logic [11:0] RegIrqStatus = 12'h090;
  localparam logic [11:0] RegIrqEnable = 12'h094;
  localparam logic [11:0] RegStJPattern0 = 12'h100;
  localparam logic [11:0] RegStJPattern1 = 12'h104;
  localparam logic [11:0] RegStJPattern2 = 12'h108;
  localparam logic [11:0] RegStJFlip = 12'h10C;
  localparam logic [11:0] RegStCPattern = 12'h110;
  localparam logic [11:0] RegStCFlip = 12'h114;
  localparam logic [11:0] RegStCmpPattern = 12'h118;
  localparam logic [11:0] RegStCmpFlip = 12'h11C;
  localparam logic [11:0] RegStReqPattern = 12'h120;
  localparam logic [11:0] RegStReqFlip = 12'h124;
  localparam logic [11:0] RegStJResult0 = 12'h140;
  localparam logic [11:0] RegStCResult0 = 12'h160;
  localparam logic [11:0] RegStCmpResult = 12'h180;
  localparam logic [11:0] RegStReqResult = 12'h184;
  localparam logic [11:0] RegStTagCommand = 12'h188;
  localparam logic [11:0] RegStTagStatus = 12'h18C;
  localparam logic [11:0] RegCntCommit0 = 12'h200;
  localparam logic [11:0] RegCntCommit1 = 12'h204;
  localparam logic [11:0] RegCntVp0 = 12'h210;
  localparam logic [11:0] RegCntRollback0 = 12'h240;
  localparam logic [11:0] RegCntCorrected = 12'h280;
  localparam logic [11:0] RegCntUncorrectable = 12'h284;
  localparam logic [11:0] RegCntSlverr = 12'h288;
  localparam logic [11:0] RegCntFullStall0 = 12'h28C;
  localparam logic [11:0] RegCntFullStall1 = 12'h290;
  localparam logic [11:0] RegPeakOccupancy = 12'h294;

  // CTRL fields
  localparam logic [31:0] CtrlMode = 32'h0000_0001;
  localparam logic [31:0] CtrlSelftest = 32'h0000_0002;

  // COMMAND bits, exactly one per write
  localparam logic [31:0] CommandStart = 32'h0000_0001;
  localparam logic [31:0] CommandDrain = 32'h0000_0002;
  localparam logic [31:0] CommandResume = 32'h0000_0004;
  localparam logic [31:0] CommandForceVp = 32'h0000_0008;

  // STATUS fields
  localparam logic [31:0] StatusMode = 32'h0000_0001;
  localparam logic [31:0] StatusDrained = 32'h0000_0002;
  localparam logic [31:0] StatusEscalated = 32'h0000_0004;
  localparam logic [31:0] StatusStarted = 32'h0000_0008;
  localparam logic [31:0] StatusDrainRequest = 32'h0000_0010;
  localparam int unsigned StatusContextShift = 8;
  localparam int unsigned StatusContextStride = 4;

  // ERR_INFO fields
  localparam logic [31:0] ErrInfoValid = 32'h8000_0000;
  localparam logic [31:0] ErrInfoValidated = 32'h0000_0020;
  localparam logic [31:0] ErrInfoUncorrectable = 32'h0000_0040;
  localparam logic [31:0] ErrInfoContext = 32'h0000_0010;

  // IRQ bits
  localparam logic [31:0] IrqRollback = 32'h0000_0001;
  localparam logic [31:0] IrqCorrected = 32'h0000_0002;
  localparam logic [31:0] IrqDrainError = 32'h0000_0004;
  localparam logic [31:0] IrqDrained = 32'h0000_0008;
  localparam logic [31:0] IrqEscalation = 32'h0000_0010;

  // Peripheral access log entry
  typedef struct packed {
    logic        write;
    logic [11:0] offset;
    logic [31:0] data;
  } srr_periph_access_t;

  // Status field of one context
  function automatic logic [2:0] status_context_state(logic [31:0] status, int unsigned ctx);
    return 3'((status >> (StatusContextShift + StatusContextStride * ctx)) & 32'h7);
  endfunction

  // Read an objcopy verilog hex file (byte records, @ byte addresses) as {address, byte} pairs
  function automatic int read_hex(input string file, output logic [39:0] bytes[$]);
    int           fd;
    string        token;
    logic  [31:0] address;
    logic  [ 7:0] value;
    bytes.delete();
    fd = $fopen(file, "r");
    if (fd == 0) begin
      return -1;
    end
    address = '0;
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token.len() > 0 && token[0] == "@") begin
        address = token.substr(1, token.len() - 1).atohex();
      end else begin
        value = 8'(token.atohex());
        bytes.push_back({address, value});
        address = address + 1;
      end
    end
    $fclose(fd);
    return bytes.size();
  endfunction

  // Small seeded generator, one per model, so draws do not depend on process order
  function automatic logic [31:0] xorshift32(ref logic [31:0] state);
    logic [31:0] value;
    value = state;
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    state = value;
    return value;
  endfunction

endpackage
