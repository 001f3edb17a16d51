// akeley-tm shared widths, fields and states
package akt_pkg;

  // Field widths. Parameters of a build (NUM_LINKS, RING_DEPTH, MAX_TRIG)
  // pick how much of each field is used, so the widths hold the largest build.
  localparam int MaxLinks = 16;
  localparam int LinkIdxW = 4;
  localparam int HitW = 32;
  localparam int HeaderBcidW = 8;
  localparam int BcidW = 12;
  localparam int OrbitW = 32;
  // Tests that run past the wrap of the crossing count build it narrower
`ifdef AKT_XING_W
  localparam int XingW = `AKT_XING_W;
`else
  localparam int XingW = 32;
`endif
  localparam int XingLowW = 16;
  // Every step of the header extension is below 2^XingStepW crossings
  localparam int XingStepW = BcidW + 1;
  localparam int BankCells = 2048;
  localparam int CellW = 11;
  localparam int ListCountW = 12;
  localparam int DropW = 12;
  localparam int UsedCellsW = 16;
  localparam int MaxRingDepth = 1024;
  localparam int MaxSlotW = 10;
  localparam int DirTagW = 8;
  localparam int BlockedW = 3;
  localparam int MaxTrig = 16;
  localparam int TrigIdxW = 4;
  localparam int TrigCountW = 5;
  localparam int TrigIdW = 32;
  localparam int WindowW = 4;
  localparam int OffsetW = 4;
  localparam int QueueDepth = 128;
  localparam int MarginW = 5;
  localparam int LatencyW = 12;
  localparam int WeightW = 5;
  localparam int PoliceRateW = 9;
  localparam int PoliceBurstW = 12;
  localparam int QuotaW = 16;
  localparam int WalkTagW = 6;
  localparam int SealSpan = 32;

  // Bank error correction
  localparam int DataCheckW = 7;
  localparam int DataCodeW = HitW + DataCheckW;
  localparam int LinkCheckW = 5;
  localparam int LinkCodeW = CellW + LinkCheckW;
  localparam int RetiredW = 12;
  localparam int EccBitW = 6;
  localparam int EarlyHits = 48;
  localparam int LinkDropW = 11;

  // Clustering. The finder's ring holds the held clusters and the records
  // waiting to leave, at most 2 * OpenClusters + 1 of them, and one slot more
  // keeps the tail off the head.
  localparam int OpenClusters = 4;
  localparam int ClusterSlots = 2 * OpenClusters + 2;
  localparam int ClusterSizeW = 6;
  localparam int ClusterPixelsMax = (1 << ClusterSizeW) - 1;
  localparam int ClusterTotW = 8;
  localparam int ClusterCodeW = 9;

  // Link word
  typedef logic [HitW-1:0] hit_word_t;

  typedef struct packed {
    logic [3:0] chip;
    logic [8:0] column;
    logic [9:0] row;
    logic [3:0] tot;
    logic [4:0] flags;
  } hit_t;

  // Cluster words. An origin word carries the code where a hit has its time
  // over threshold and flags, so a lone hit with all those bits set leaves
  // with ClusterLoneTot instead.
  localparam logic [ClusterCodeW-1:0] ClusterCode = '1;
  localparam logic [3:0] ClusterLoneTot = 4'd14;

  typedef struct packed {
    logic [3:0] chip;
    logic [8:0] column;
    logic [9:0] row;
    logic [ClusterCodeW-1:0] code;
  } cluster_origin_t;

  // The spans are highest less lowest, 0 to ClusterPixelsMax - 1. The row
  // span in bits 5:0 is never all ones, so a size word never carries the code.
  typedef struct packed {
    logic [4:0] flags;
    logic split;
    logic [ClusterTotW-1:0] tot;
    logic [ClusterSizeW-1:0] pixels;
    logic [ClusterSizeW-1:0] column_span;
    logic [ClusterSizeW-1:0] row_span;
  } cluster_size_t;

  // Takes bits 8:0 of a word of a clustered link that is not in a size
  // word's place
  function automatic logic cluster_origin(input logic [ClusterCodeW-1:0] low_bits);
    return low_bits == ClusterCode;
  endfunction

  // Slot of a cluster finder's ring: a cluster, or a close entry as taken
  typedef enum logic {
    SLOT_CLUSTER = 1'b0,
    SLOT_CLOSE   = 1'b1
  } cluster_slot_kind_e;

  typedef struct packed {
    logic [3:0] chip;
    logic [8:0] column_low;
    logic [8:0] column_high;
    logic [9:0] row_low;
    logic [9:0] row_high;
    logic [ClusterSizeW-1:0] pixels;
    logic [ClusterTotW-1:0] tot;
    logic [4:0] flags;
    logic split;
    logic full;
    logic [XingLowW-1:0] xing;
  } cluster_record_t;

  localparam int ClusterRecordW = $bits(cluster_record_t);

  typedef struct packed {
    logic [ClusterRecordW-XingW-HitW-1:0] spare;
    logic [XingW-1:0] last;
    logic [HitW-1:0] data;
  } cluster_close_t;

  typedef union packed {
    cluster_record_t cluster;
    cluster_close_t close;
  } cluster_slot_t;

  typedef logic [XingW-1:0] xing_t;
  typedef logic [XingW-XingStepW-1:0] xing_high_t;
  typedef logic signed [XingStepW+1:0] xing_delta_t;

  // A crossing or distance moved by a delta below 2^(XingStepW+1) in size.
  // The delta is added to the low bits alone, and their carry or borrow
  // picks the high bits or their increment or decrement, which the caller
  // forms from a register beside the sum.
  function automatic xing_t xing_moved(input xing_t value, input xing_high_t high_up,
                                       input xing_high_t high_down, input xing_delta_t delta);
    logic [XingStepW+1:0] low;
    xing_high_t high;
    low = {2'b00, value[XingStepW-1:0]} + delta;
    if (low[XingStepW+1]) begin
      high = high_down;
    end else if (low[XingStepW]) begin
      high = high_up;
    end else begin
      high = value[XingW-1:XingStepW];
    end
    return {high, low[XingStepW-1:0]};
  endfunction

  // Lag of the collector behind the crossing count (NOW - g). It is one bit
  // wider than a crossing so that it can also hold -1, and it stops at
  // CollectLagMax. A trigger taken at a lag of CollectLagFar or more is
  // expired, which keeps the distance from g to every live window below
  // 2^(XingW-1).
  localparam int CollectLagW = XingW + 1;
  typedef logic [CollectLagW-1:0] collect_lag_t;
  localparam collect_lag_t CollectLagMax = collect_lag_t'((64'(1) << XingW) - 1);
  localparam collect_lag_t CollectLagFar =
      collect_lag_t'((64'(1) << (XingW - 1)) - (1 << WindowW));

  typedef logic [XingLowW-1:0] xing_low_t;
  typedef logic [BcidW-1:0] bcid_t;
  typedef logic [OrbitW-1:0] orbit_t;
  typedef logic [CellW-1:0] cell_t;
  typedef logic [LinkIdxW-1:0] link_idx_t;
  typedef logic [MaxSlotW-1:0] slot_t;
  typedef logic [TrigIdxW-1:0] trig_idx_t;

  // Header extension terms, shared by the lanes. The page of a bcid is its
  // bits above the header's low bits. A locking header is extended back from
  // the counter's page, or, before the first page of the orbit, from the
  // orbit's last page. The extension steps back by at most one page more.
  localparam int PageW = BcidW - HeaderBcidW;
  localparam int PageOffsetW = XingStepW + 1;
  localparam int PageBackW = HeaderBcidW + 2;
  localparam int AliasStepW = HeaderBcidW + 1;
  localparam int PageSteps = 2;

  typedef logic [PageW-1:0] page_t;

  // Follows the crossing counter a cycle late. start[k] is the low XingStepW
  // bits of word_now less word_bcid's low bits and k pages, signed.
  // wrap_start[k] is the same less the span of the orbit's last page
  // (ORBIT_LEN mod 256, in 1 to 256), and wrap_back[k] is the bcid's low bits
  // plus k pages plus that span.
  typedef struct packed {
    logic [PageSteps-1:0][PageOffsetW-1:0] start;
    logic [PageSteps-1:0][PageOffsetW-1:0] wrap_start;
    logic [PageSteps-1:0][PageBackW-1:0] wrap_back;
    page_t page_down;
    logic page_zero;
    logic page_above_one;
  } page_terms_t;

  // Follows ORBIT_LEN. remainder is ORBIT_LEN mod 256.
  typedef struct packed {
    logic [HeaderBcidW-1:0] last_low;
    page_t last_page;
    page_t last_page_down;
    logic last_page_zero;
    logic last_page_above_one;
    logic [HeaderBcidW-1:0] remainder;
  } wrap_terms_t;

  // Follows the close horizon. The lanes test crossings against h by their
  // distance back from the NOW of the word in their check stage. distance
  // is registered, with the now of two cycles before. reset_distance uses
  // word_now, the now of the cycle before, for the next cycle's word.
  typedef struct packed {
    xing_t distance;
    xing_t reset_distance;
  } horizon_terms_t;

  // List flags, carried by markers, directory entries and link words
  typedef struct packed {
    logic lost;
    logic error;
    logic late;
    logic truncated;
  } list_flags_t;

  // Close of one run of crossings, from the lane's open crossing up to xing.
  // The first crossing of the run takes dropped and flags. The later ones
  // are empty, and take the flags too only when run_flagged is set.
  // masked: the link's mask removed at least one hit of the first crossing
  typedef struct packed {
    logic masked;
    logic run_flagged;
    list_flags_t flags;
    logic [DropW-1:0] dropped;
  } close_info_t;

  // Lane stream from the link ingress to the ingress queues
  typedef enum logic {
    LANE_HIT   = 1'b0,
    LANE_CLOSE = 1'b1
  } lane_kind_e;

  typedef struct packed {
    lane_kind_e kind;
    xing_t xing;
    logic [HitW-1:0] data;
  } lane_entry_t;

  // Marker payload in a network word
  typedef struct packed {
    logic [HitW-DropW-$bits(list_flags_t)-2:0] reserved;
    logic masked;
    list_flags_t flags;
    logic [DropW-1:0] dropped;
  } marker_t;

  typedef enum logic {
    NET_HIT    = 1'b0,
    NET_MARKER = 1'b1
  } net_kind_e;

  typedef struct packed {
    link_idx_t bank;
    link_idx_t link;
    net_kind_e kind;
    xing_low_t xing;
    logic [HitW-1:0] data;
    logic [BlockedW-1:0] blocked;
  } net_word_t;

  // Directory entry of one list
  typedef struct packed {
    logic [DirTagW-1:0] tag;
    logic masked;
    list_flags_t flags;
    logic [DropW-1:0] dropped;
    logic [ListCountW-1:0] count;
    cell_t tail;
    cell_t head;
  } dir_entry_t;

  // Command stream
  localparam int CmdOpcodeLsb = 60;
  localparam int CmdClassBit = 59;
  localparam int CmdBcidLsb = 32;

  typedef enum logic [3:0] {
    CMD_ACCEPT     = 4'h1,
    CMD_ROI_ACCEPT = 4'h2
  } cmd_opcode_e;

  typedef enum logic {
    CLASS_PHYS = 1'b0,
    CLASS_SPY  = 1'b1
  } trig_class_e;

  localparam int NumClasses = 2;

  // Trigger handed to the matcher
  typedef struct packed {
    trig_idx_t slot;
    logic [TrigIdW-1:0] id;
    orbit_t orbit;
    bcid_t bcid;
    xing_t first;
    logic [WindowW-1:0] window;
    logic [OffsetW-1:0] offset;
    trig_class_e trig_class;
    logic expired;
    logic cmd_error;
    // Region-of-interest accept, and its links (every link for an accept)
    logic roi;
    logic [MaxLinks-1:0] links;
  } trig_rec_t;

  // Fragment words
  localparam logic [3:0] FragMagic = 4'hA;

  typedef struct packed {
    logic [3:0] magic;
    logic [1:0] reserved;
    logic masked;
    logic clustered;
    logic roi;
    logic cmd_error;
    logic expired;
    trig_class_e trig_class;
    logic [OffsetW-1:0] offset;
    logic [WindowW-1:0] window;
    bcid_t bcid;
  } frag_info_t;

  typedef struct packed {
    logic [7:0] reserved;
    logic [7:0] num_links;
    logic [15:0] hits;
  } frag_size_t;

  typedef struct packed {
    link_idx_t link;
    list_flags_t flags;
    logic data_error;
    logic [LinkDropW-1:0] dropped;
    logic [ListCountW-1:0] count;
  } link_word_t;

  // Error trailer and filler word of a fragment with bank errors
  localparam logic [3:0] FragTrailerMagic = 4'hE;
  localparam logic [HitW-1:0] FragFiller = 32'hFFFF_FFFF;

  typedef struct packed {
    logic [3:0] magic;
    logic [11:0] reserved;
    logic [MaxLinks-1:0] links;
  } frag_trailer_t;

  // Per-link counters
  typedef enum logic [2:0] {
    LINK_CNT_STORED,
    LINK_CNT_QUOTA_DROP,
    LINK_CNT_POLICE_DROP,
    LINK_CNT_OVERFLOW_DROP,
    LINK_CNT_LATE,
    LINK_CNT_ERROR,
    LINK_CNT_UNLOCKED_DROP
  } link_counter_e;

  localparam int NumLinkCounters = 7;

  // Global counters
  typedef enum logic [2:0] {
    GLB_CNT_ACCEPT,
    GLB_CNT_FRAG_PHYS,
    GLB_CNT_FRAG_SPY,
    GLB_CNT_EXPIRED,
    GLB_CNT_CMD_ERROR,
    GLB_CNT_CMD_UNKNOWN,
    GLB_CNT_ORBIT_ERROR,
    GLB_CNT_ROI_ACCEPT
  } global_counter_e;

  localparam int NumGlobalCounters = 8;

  // Bank counters
  typedef enum logic [2:0] {
    BANK_CNT_DATA_CORRECTED,
    BANK_CNT_DATA_UNCORRECTABLE,
    BANK_CNT_POINTER_CORRECTED,
    BANK_CNT_POINTER_UNCORRECTABLE
  } bank_counter_e;

  localparam int NumBankCounters = 4;

  // Cluster counters
  typedef enum logic [1:0] {
    CLU_CNT_SENT,
    CLU_CNT_SPLIT_FULL,
    CLU_CNT_SPLIT_SIZE
  } cluster_counter_e;

  localparam int NumClusterCounters = 3;

  // Pixel monitors: mask tables, occupancy maps and hot-pixel candidates
  localparam int PixelW = 23;
  localparam int PixelLsb = HitW - PixelW;
  localparam int MaskEntries = 16;
  localparam int MaskIdxW = 4;
  localparam int MaskCountW = 16;
  localparam int HotCandidates = 4;
  localparam int CandidateIdxW = 2;
  localparam int CandidateCountW = 16;
  localparam int MapRegions = 128;
  localparam int RegionW = 7;
  localparam int MapCountW = 32;
  localparam int IntervalCountW = 16;
  localparam int IntervalNumberW = 8;
  localparam int HotIntervalW = 5;
  localparam int HotLevelW = 16;
  localparam int HotIntervalMin = 8;
  localparam int HotIntervalMax = 20;
  localparam int HotIntervalReset = 12;
  localparam int HotNominateReset = 128;
  localparam int HotThresholdReset = 64;
  localparam int MapReadWait = 16;

  typedef logic [PixelW-1:0] pixel_t;
  typedef logic [RegionW-1:0] region_t;

  typedef struct packed {
    logic valid;
    logic automatic_entry;
    pixel_t pixel;
  } mask_entry_t;

  // Map row of one region. The interval count belongs to the interval whose
  // low number bits it carries.
  typedef struct packed {
    logic [63-MapCountW-IntervalCountW-IntervalNumberW:0] spare;
    logic [IntervalNumberW-1:0] interval_number;
    logic [IntervalCountW-1:0] interval_count;
    logic [MapCountW-1:0] count;
  } map_row_t;

  // Region of a pixel {chip, column, row}: chip, column bit 8 and row bits 9:8
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic region_t pixel_region(input pixel_t pixel);
    return {pixel[22:18], pixel[9:8]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Monitor counters, per link
  typedef enum logic [2:0] {
    MON_CNT_MASKED_HITS,
    MON_CNT_NOMINATIONS,
    MON_CNT_NOMINATIONS_LOST,
    MON_CNT_HOT_MASKED,
    MON_CNT_MASK_FULL,
    MON_CNT_MAP_MISSED
  } monitor_counter_e;

  localparam int NumMonitorCounters = 6;

  // Monitor reads from the register block
  typedef enum logic [1:0] {
    MON_READ_MASK,
    MON_READ_MASK_COUNT,
    MON_READ_MAP
  } monitor_read_e;

  // Register map, byte addresses
  localparam int RegAddrW = 16;
  localparam logic [RegAddrW-1:0] RegId = 16'h0000;
  localparam logic [RegAddrW-1:0] RegBuild = 16'h0004;
  localparam logic [RegAddrW-1:0] RegCtrl = 16'h0008;
  localparam logic [RegAddrW-1:0] RegResync = 16'h000C;
  localparam logic [RegAddrW-1:0] RegStatus = 16'h0010;
  localparam logic [RegAddrW-1:0] RegLocked = 16'h0014;
  localparam logic [RegAddrW-1:0] RegBcid = 16'h0018;
  localparam logic [RegAddrW-1:0] RegOrbit = 16'h001C;
  localparam logic [RegAddrW-1:0] RegNow = 16'h0020;
  localparam logic [RegAddrW-1:0] RegHorizon = 16'h0024;
  localparam logic [RegAddrW-1:0] RegSealed = 16'h0028;
  localparam logic [RegAddrW-1:0] RegCollect = 16'h002C;
  localparam logic [RegAddrW-1:0] RegUsedCells = 16'h0030;
  localparam logic [RegAddrW-1:0] RegInFlight = 16'h0034;
  localparam logic [RegAddrW-1:0] RegEnableXing = 16'h0038;
  localparam logic [RegAddrW-1:0] RegOrbitLen = 16'h0040;
  localparam logic [RegAddrW-1:0] RegLatency = 16'h0044;
  localparam logic [RegAddrW-1:0] RegWindow = 16'h0048;
  localparam logic [RegAddrW-1:0] RegLateMargin = 16'h004C;
  localparam logic [RegAddrW-1:0] RegSpyWeight = 16'h0050;
  localparam logic [RegAddrW-1:0] RegPoliceRate = 16'h0054;
  localparam logic [RegAddrW-1:0] RegPoliceBurst = 16'h0058;
  localparam logic [RegAddrW-1:0] RegTrigBusyLevel = 16'h005C;
  localparam logic [RegAddrW-1:0] RegBufBusyLevel = 16'h0060;
  localparam logic [RegAddrW-1:0] RegLinkReserveBase = 16'h0080;
  localparam logic [RegAddrW-1:0] RegLinkCapBase = 16'h00C0;
  localparam logic [RegAddrW-1:0] RegGlobalCounterBase = 16'h0100;
  localparam logic [RegAddrW-1:0] RegLinkCounterBase = 16'h0200;
  localparam int LinkCounterStride = 32;
  localparam logic [RegAddrW-1:0] RegEccInject = 16'h0064;
  localparam logic [RegAddrW-1:0] RegEccCapture = 16'h0068;
  localparam logic [RegAddrW-1:0] RegBankCounterBase = 16'h0400;
  localparam int BankCounterStride = 32;
  localparam logic [RegAddrW-1:0] RegClusterEnable = 16'h006C;
  localparam logic [RegAddrW-1:0] RegClusterCounterBase = 16'h0600;
  localparam int ClusterCounterStride = 32;

  // Pixel monitors: settings, counters, mask tables and maps
  localparam logic [RegAddrW-1:0] RegHotInterval = 16'h0F00;
  localparam logic [RegAddrW-1:0] RegHotNominate = 16'h0F04;
  localparam logic [RegAddrW-1:0] RegHotThreshold = 16'h0F08;
  localparam logic [RegAddrW-1:0] RegMaskLinks = 16'h0F0C;
  localparam logic [RegAddrW-1:0] RegAutoLinks = 16'h0F10;
  localparam logic [RegAddrW-1:0] RegHotClear = 16'h0F14;
  localparam logic [RegAddrW-1:0] RegMapClear = 16'h0F18;
  localparam logic [RegAddrW-1:0] RegMonitorCounterBase = 16'h0800;
  localparam int MonitorCounterStride = 32;
  localparam logic [RegAddrW-1:0] RegMaskBase = 16'h1000;
  localparam int MaskLinkStride = 128;
  localparam int MaskEntryStride = 8;
  localparam logic [RegAddrW-1:0] RegOccBase = 16'h8000;
  localparam int OccLinkStride = 512;

  // Register word address and fields
  localparam int RegWordLsb = 2;
  localparam int RegArrayLsb = $clog2(MaxLinks * 4);
  localparam int CtrlEnableBit = 0;
  localparam int CtrlClearBit = 1;
  localparam int CtrlW = 2;
  localparam int WindowOffsetLsb = 8;
  localparam int MaskValidBit = 31;
  localparam int MaskAutomaticBit = 30;
  localparam int MaskReservedLsb = PixelW;
  localparam int MaskCountBit = 2;

  localparam logic [31:0] BlockId = 32'h414B_5401;

  // Register limits
  localparam int OrbitLenMax = 4095;
  localparam int LateMarginMax = 24;
  localparam int WindowMax = 15;
  localparam int RingGuardSlack = 8;
  localparam int SpyWeightMax = 16;
  localparam int PoliceRateMax = 256;

  // Reset values
  localparam int OrbitLenReset = 3564;
  localparam int LatencyReset = 400;
  localparam int WindowReset = 3;
  localparam int OffsetReset = 1;
  localparam int LateMarginReset = 16;
  localparam int SpyWeightReset = 2;
  localparam int PoliceRateReset = 256;
  localparam int PoliceBurstReset = 64;
  localparam logic [MaxLinks-1:0] ClusterEnableReset = '0;

  // AXI response codes
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;

  // Stored words of the bank RAMs and the outcome of their check
  typedef logic [DataCodeW-1:0] data_code_t;
  typedef logic [LinkCodeW-1:0] link_code_t;

  typedef enum logic [1:0] {
    ECC_CLEAN,
    ECC_CORRECTED,
    ECC_UNCORRECTABLE
  } ecc_status_e;

  typedef enum logic {
    ECC_RAM_DATA    = 1'b0,
    ECC_RAM_POINTER = 1'b1
  } ecc_ram_e;

  // Where a walk request's cell came from
  typedef enum logic [1:0] {
    WALK_FROM_SLOT,
    WALK_FROM_LINK,
    WALK_FROM_NEXT
  } walk_source_e;

  // Hsiao code columns of the bank codes (akt_secded_encode and
  // akt_secded_decode), highest data bit first. The data code uses the 32
  // smallest 7-bit values of weight 3.
  localparam logic [HitW-1:0][DataCheckW-1:0] DataColumns = {
    7'h62, 7'h61, 7'h58, 7'h54, 7'h52, 7'h51, 7'h4C, 7'h4A,
    7'h49, 7'h46, 7'h45, 7'h43, 7'h38, 7'h34, 7'h32, 7'h31,
    7'h2C, 7'h2A, 7'h29, 7'h26, 7'h25, 7'h23, 7'h1C, 7'h1A,
    7'h19, 7'h16, 7'h15, 7'h13, 7'h0E, 7'h0D, 7'h0B, 7'h07
  };

  localparam logic [CellW-1:0][LinkCheckW-1:0] LinkColumns = {
    5'h1F, 5'h1C, 5'h1A, 5'h19, 5'h16, 5'h15, 5'h13, 5'h0E, 5'h0D, 5'h0B, 5'h07
  };

  // Directory tag. It is taken from the crossing bits that a network word
  // carries, because the bank writes it from the marker's 16-bit crossing and
  // a full crossing count would differ above bit 15.
  function automatic logic [DirTagW-1:0] dir_tag(input xing_low_t xing, input int slot_bits);
    return DirTagW'(xing >> slot_bits);
  endfunction

endpackage
