package hfh_regs_pkg;

  import hfh_pkg::*;

  // register blocks
  typedef enum logic [2:0] {
    BLOCK_NONE    = 3'd0,
    BLOCK_GLOBAL  = 3'd1,
    BLOCK_PORT    = 3'd2,
    BLOCK_PROFILE = 3'd3,
    BLOCK_CHANNEL = 3'd4,
    BLOCK_RING    = 3'd5
  } hfh_regs_block_e;

  localparam int unsigned BlockIndexW = 8;
  localparam int unsigned RegOffsetW = 12;

  // one decoded access, held stable while it is handled
  typedef struct packed {
    logic                   write;
    hfh_regs_block_e        block;
    logic [BlockIndexW-1:0] index;
    logic [RegOffsetW-1:0]  offset;
    logic [LiteDataW-1:0]   data;
    logic [LiteDataW/8-1:0] strb;
    logic [LiteAddrW-1:0]   address;
  } hfh_regs_access_t;

  // causes of a refused access, bit positions of GLOBAL.ERROR_STATUS
  localparam int unsigned ErrReadOnly = 0;
  localparam int unsigned ErrUnmapped = 1;
  localparam int unsigned ErrStrobe = 2;
  localparam int unsigned ErrValue = 3;
  localparam int unsigned ErrBusy = 4;
  localparam int unsigned ErrRate = 5;
  localparam int unsigned ErrReserve = 6;
  localparam int unsigned ErrRingState = 7;
  localparam int unsigned ErrProfileUse = 8;
  localparam int unsigned NumErrors = 9;

  typedef logic [NumErrors-1:0] hfh_regs_cause_t;

  // global block
  localparam logic [RegOffsetW-1:0] GlobalId = 12'h000;
  localparam logic [RegOffsetW-1:0] GlobalConfig = 12'h004;
  localparam logic [RegOffsetW-1:0] GlobalCells = 12'h008;
  localparam logic [RegOffsetW-1:0] GlobalControl = 12'h010;
  localparam logic [RegOffsetW-1:0] GlobalStatus = 12'h014;
  localparam logic [RegOffsetW-1:0] GlobalTickPeriod = 12'h018;
  localparam logic [RegOffsetW-1:0] GlobalQuantum = 12'h01C;
  localparam logic [RegOffsetW-1:0] GlobalUrgentRate = 12'h020;
  localparam logic [RegOffsetW-1:0] GlobalRateSum = 12'h024;
  localparam logic [RegOffsetW-1:0] GlobalCommittedCells = 12'h028;
  localparam logic [RegOffsetW-1:0] GlobalErrorStatus = 12'h030;
  localparam logic [RegOffsetW-1:0] GlobalErrorAddress = 12'h034;
  localparam logic [RegOffsetW-1:0] GlobalWriteLimit = 12'h070;
  localparam logic [RegOffsetW-1:0] GlobalCounters = 12'h040;
  localparam int unsigned GlobalCounterCount = 12;
  localparam logic [RegOffsetW-1:0] GlobalCountersEnd =
      GlobalCounters + RegOffsetW'(4 * GlobalCounterCount);

  localparam logic [31:0] BlockId = 32'h4846_0100;
  localparam int unsigned TickPeriodMin = 256;
  localparam logic [15:0] TickPeriodReset = 16'd320;
  localparam logic [15:0] QuantumReset = 16'd512;
  localparam logic [8:0] WriteBurstsReset = 9'd256;
  localparam logic [9:0] WriteBeatsReset = 10'd512;
  localparam logic [9:0] WriteBeatsMin = 10'd4;

  // recovery counters, in register order from 0x040
  localparam int unsigned CountRequests = 0;
  localparam int unsigned CountTimeouts = 1;
  localparam int unsigned CountResponses = 2;
  localparam int unsigned CountResponseFormat = 3;
  localparam int unsigned CountResponseContext = 4;
  localparam int unsigned CountResponseGeneration = 5;
  localparam int unsigned CountResponseSession = 6;
  localparam int unsigned CountResponseCredit = 7;
  localparam int unsigned CountResponseSplit = 8;
  localparam int unsigned CountResponseCount = 9;
  localparam int unsigned CountResponseError = 10;
  localparam int unsigned CountResponseOverrun = 11;

  // port block
  localparam logic [RegOffsetW-1:0] PortControl = 12'h000;
  localparam logic [RegOffsetW-1:0] PortGroupAddress = 12'h010;
  localparam logic [RegOffsetW-1:0] PortGroupUdpPort = 12'h014;
  localparam logic [RegOffsetW-1:0] PortGroupTarget = 12'h018;
  localparam logic [RegOffsetW-1:0] PortGroupCommand = 12'h01C;
  localparam logic [RegOffsetW-1:0] PortGroupStatus = 12'h020;
  localparam logic [RegOffsetW-1:0] PortDrops = 12'h040;
  localparam logic [RegOffsetW-1:0] PortFrames = 12'h080;
  localparam logic [RegOffsetW-1:0] PortDropsEnd = PortDrops + RegOffsetW'(4 * NumDropReasons);
  localparam int unsigned PortCounterCount = NumDropReasons + 1;
  localparam int unsigned CountFrames = NumDropReasons;

  // group command status, GROUP_PAIR is made here and never by a port
  localparam logic [2:0] GroupPair = 3'd4;

  // profile block
  localparam logic [RegOffsetW-1:0] ProfileHeader = 12'h000;
  localparam logic [RegOffsetW-1:0] ProfileSession = 12'h004;
  localparam logic [RegOffsetW-1:0] ProfileSequence = 12'h008;
  localparam logic [RegOffsetW-1:0] ProfileCount = 12'h00C;
  localparam logic [RegOffsetW-1:0] ProfileLength = 12'h010;
  localparam logic [RegOffsetW-1:0] ProfileAdjust = 12'h014;
  localparam logic [RegOffsetW-1:0] ProfileFirstLo = 12'h018;
  localparam logic [RegOffsetW-1:0] ProfileFirstHi = 12'h01C;

  // channel block
  localparam logic [RegOffsetW-1:0] ChannelControl = 12'h000;
  localparam logic [RegOffsetW-1:0] ChannelGapWindow = 12'h004;
  localparam logic [RegOffsetW-1:0] ChannelLineTimeout = 12'h008;
  localparam logic [RegOffsetW-1:0] ChannelRequestTimeout = 12'h00C;
  localparam logic [RegOffsetW-1:0] ChannelRetries = 12'h010;
  localparam logic [RegOffsetW-1:0] ChannelReserveCells = 12'h014;
  localparam logic [RegOffsetW-1:0] ChannelCapCells = 12'h018;
  localparam logic [RegOffsetW-1:0] ChannelRingMask = 12'h01C;
  localparam logic [RegOffsetW-1:0] ChannelUrgentKinds = 12'h020;
  localparam logic [RegOffsetW-1:0] ChannelCommit = 12'h030;
  localparam logic [RegOffsetW-1:0] ChannelState = 12'h034;
  localparam logic [RegOffsetW-1:0] ChannelCellsUsed = 12'h038;
  localparam logic [RegOffsetW-1:0] ChannelCounters = 12'h040;
  localparam int unsigned ChannelCounterCount = 10;
  localparam logic [RegOffsetW-1:0] ChannelCountersEnd =
      ChannelCounters + RegOffsetW'(4 * ChannelCounterCount);

  // channel counters, in register order from 0x40
  localparam int unsigned CountMessages = 0;
  localparam int unsigned CountDupA = 1;
  localparam int unsigned CountDupB = 2;
  localparam int unsigned CountDupR = 3;
  localparam int unsigned CountStale = 4;
  localparam int unsigned CountRefused = 5;
  localparam int unsigned CountGaps = 6;
  localparam int unsigned CountRecovered = 7;
  localparam int unsigned CountLost = 8;
  localparam int unsigned CountLineDown = 9;

  // ring block
  localparam logic [RegOffsetW-1:0] RingControl = 12'h000;
  localparam logic [RegOffsetW-1:0] RingStatus = 12'h004;
  localparam logic [RegOffsetW-1:0] RingBaseLo = 12'h008;
  localparam logic [RegOffsetW-1:0] RingBaseHi = 12'h00C;
  localparam logic [RegOffsetW-1:0] RingSizeLog2 = 12'h010;
  localparam logic [RegOffsetW-1:0] RingWeight = 12'h014;
  localparam logic [RegOffsetW-1:0] RingMinRate = 12'h018;
  localparam logic [RegOffsetW-1:0] RingPublishTimer = 12'h01C;
  localparam logic [RegOffsetW-1:0] RingCombineTimer = 12'h020;
  localparam logic [RegOffsetW-1:0] RingThreshold = 12'h024;
  localparam logic [RegOffsetW-1:0] RingWritebackLo = 12'h028;
  localparam logic [RegOffsetW-1:0] RingWritebackHi = 12'h02C;
  localparam logic [RegOffsetW-1:0] RingReadPointer = 12'h030;
  localparam logic [RegOffsetW-1:0] RingWritePointer = 12'h034;
  localparam logic [RegOffsetW-1:0] RingPublishedPointer = 12'h038;
  localparam logic [RegOffsetW-1:0] RingIrqStatus = 12'h040;
  localparam logic [RegOffsetW-1:0] RingErrorStatus = 12'h044;
  localparam logic [RegOffsetW-1:0] RingCounters = 12'h050;
  localparam int unsigned RingCounterCount = 4;
  localparam logic [RegOffsetW-1:0] RingCountersEnd =
      RingCounters + RegOffsetW'(4 * RingCounterCount);

  localparam int unsigned CountRecords = 0;
  localparam int unsigned CountBytes = 1;
  localparam int unsigned CountDrops = 2;
  localparam int unsigned CountPublishes = 3;

  localparam logic [4:0] SizeLog2Min = 5'd12;
  localparam logic [4:0] SizeLog2Max = 5'd30;
  localparam logic [15:0] RequestMinRateReset = 16'd512;

  // smallest nonzero THRESHOLD, twice the largest record a ring holds plus 56
  localparam logic [31:0] LargestRecord = 32'd8216;

  function automatic logic [31:0] threshold_floor(input logic [4:0] size_log2);
    logic [31:0] half;
    logic [31:0] largest;
    half = 32'(33'd1 << size_log2) >> 1;
    largest = (half - 32'd32 < LargestRecord) ? half - 32'd32 : LargestRecord;
    return 2 * largest + 32'd56;
  endfunction

  // rate rule, 5 x S <= 256 x TICK_PERIOD
  localparam int unsigned RateSumW = 22;
  localparam int unsigned RateNum = 5;
  localparam int unsigned RateDen = 256;

  // channel shadows, one RAM word per channel
  typedef struct packed {
    hfh_channel_cfg_t  cfg;
    hfh_subscription_t subscription;
  } hfh_regs_shadow_t;

  localparam int unsigned ShadowW = $bits(hfh_regs_shadow_t);

  // how a mapped register takes an access
  typedef struct packed {
    logic mapped;
    logic read_only;
  } hfh_regs_kind_t;

  function automatic hfh_regs_kind_t kind_of(input hfh_regs_block_e block,
                                             input logic [RegOffsetW-1:0] offset);
    hfh_regs_kind_t kind;
    kind = '0;
    case (block)
      BLOCK_GLOBAL: begin
        case (offset)
          GlobalId, GlobalConfig, GlobalCells, GlobalStatus, GlobalRateSum,
          GlobalCommittedCells, GlobalErrorAddress: begin
            kind.mapped = 1'b1;
            kind.read_only = 1'b1;
          end
          GlobalControl, GlobalTickPeriod, GlobalQuantum, GlobalUrgentRate, GlobalErrorStatus,
          GlobalWriteLimit: begin
            kind.mapped = 1'b1;
          end
          default: begin
            if (offset >= GlobalCounters && offset < GlobalCountersEnd &&
                offset[1:0] == 2'b00) begin
              kind.mapped = 1'b1;
              kind.read_only = 1'b1;
            end
          end
        endcase
      end
      BLOCK_PORT: begin
        case (offset)
          PortControl, PortGroupAddress, PortGroupUdpPort, PortGroupTarget, PortGroupCommand: begin
            kind.mapped = 1'b1;
          end
          PortGroupStatus: begin
            kind.mapped = 1'b1;
            kind.read_only = 1'b1;
          end
          PortFrames: begin
            kind.mapped = 1'b1;
            kind.read_only = 1'b1;
          end
          default: begin
            if (offset >= PortDrops && offset < PortDropsEnd && offset[1:0] == 2'b00) begin
              kind.mapped = 1'b1;
              kind.read_only = 1'b1;
            end
          end
        endcase
      end
      BLOCK_PROFILE: begin
        kind.mapped = offset <= ProfileFirstHi && offset[1:0] == 2'b00;
      end
      BLOCK_CHANNEL: begin
        if (offset <= ChannelCommit && offset[1:0] == 2'b00) begin
          kind.mapped = 1'b1;
        end else if (offset == ChannelState || offset == ChannelCellsUsed) begin
          kind.mapped = 1'b1;
          kind.read_only = 1'b1;
        end else if (offset >= ChannelCounters &&
                     offset < ChannelCountersEnd &&
                     offset[1:0] == 2'b00) begin
          kind.mapped = 1'b1;
          kind.read_only = 1'b1;
        end
      end
      BLOCK_RING: begin
        if (offset == RingStatus || offset == RingWritePointer ||
            offset == RingPublishedPointer) begin
          kind.mapped = 1'b1;
          kind.read_only = 1'b1;
        end else if ((offset <= RingReadPointer || offset == RingIrqStatus ||
                      offset == RingErrorStatus) && offset[1:0] == 2'b00) begin
          kind.mapped = 1'b1;
        end else if (offset >= RingCounters && offset < RingCountersEnd &&
                     offset[1:0] == 2'b00) begin
          kind.mapped = 1'b1;
          kind.read_only = 1'b1;
        end
      end
      default: ;
    endcase
    return kind;
  endfunction

  // block, index and offset of a byte address, bits 1:0 ignored
  function automatic hfh_regs_access_t decode(input logic [LiteAddrW-1:0] address,
                                              input int unsigned rings);
    hfh_regs_access_t access;
    access = '0;
    access.address = address;
    access.offset = {address[RegOffsetW-1:2], 2'b00};
    if (address[19:12] == 8'h00) begin
      access.block = BLOCK_GLOBAL;
    end else if (address[19:12] == 8'h01) begin
      access.block  = BLOCK_PORT;
      access.index  = BlockIndexW'(address[11:8]);
      access.offset = {4'h0, address[7:2], 2'b00};
    end else if (address[19:13] == 7'h01) begin
      access.block  = BLOCK_PROFILE;
      access.index  = BlockIndexW'(address[12:6]);
      access.offset = {6'h00, address[5:2], 2'b00};
    end else if (address[19:14] == 6'h01) begin
      access.block  = BLOCK_CHANNEL;
      access.index  = BlockIndexW'(address[13:8]);
      access.offset = {4'h0, address[7:2], 2'b00};
    end else if (address[19:12] == 8'h10 && 32'(address[11:8]) < rings) begin
      access.block  = BLOCK_RING;
      access.index  = BlockIndexW'(address[11:8]);
      access.offset = {4'h0, address[7:2], 2'b00};
    end else if (address[19:8] == 12'h110) begin
      // the request ring takes the slot after the data rings
      access.block  = BLOCK_RING;
      access.index  = BlockIndexW'(rings);
      access.offset = {4'h0, address[7:2], 2'b00};
    end
    return access;
  endfunction

endpackage
