// Shared widths, records and unit payloads of the PDCCH blind decoder.
package rwb_pkg;

  // JOB LIMITS
  localparam int unsigned MaxCand = 48;
  localparam int unsigned CandW = 6;
  localparam int unsigned CandCountW = 8;
  localparam int unsigned MaxRnti = 8;
  localparam int unsigned RntiW = 16;
  localparam int unsigned RntiIndexW = 3;
  localparam int unsigned MaxCce = 128;
  localparam int unsigned CceW = 8;
  localparam int unsigned MaxSizes = 4;
  localparam int unsigned MaxPairs = 20;
  localparam int unsigned RingIndexW = 16;
  localparam int unsigned CycleW = 32;
  localparam int unsigned HostAddrW = 64;

  // STREAM AND SOFT BUFFER
  localparam int unsigned Lanes = 16;
  localparam int unsigned SoftW = 6;
  localparam int unsigned ValuesPerCce = 108;
  localparam int unsigned SoftWordW = Lanes * SoftW;
  localparam int unsigned SoftWords = 864;
  localparam int unsigned SoftAddrW = 10;
  localparam int unsigned TimeoutW = 24;
  localparam int unsigned OccasionW = 8;

  // CODE
  localparam int unsigned MaxA = 140;
  localparam int unsigned SizeW = 8;
  localparam int unsigned AlW = 3;
  localparam int unsigned MaxAlLog2 = 4;
  localparam int unsigned MaxK = 164;
  localparam int unsigned KW = 8;
  localparam int unsigned EW = 11;
  localparam int unsigned MaxNLog2 = 9;
  localparam int unsigned MinNLog2 = 5;
  localparam int unsigned MaxN = 512;
  localparam int unsigned NLog2W = 4;
  localparam int unsigned PosW = 9;
  localparam int unsigned CrcW = 24;
  localparam int unsigned PayloadW = 160;
  localparam int unsigned SlotW = 1;
  localparam int unsigned OsdEntryW = 6;  // OSD table store entry of one parity

  // DECODER
  localparam int unsigned LlrW = 8;
  localparam int signed LlrMax = 127;
  localparam int unsigned Paths = 8;
  localparam int unsigned PathW = 3;
  localparam int unsigned Pes = 32;
  localparam int unsigned MetricW = 12;
  localparam int unsigned MetricMax = 4095;
  localparam int unsigned OffsetW = 20;
  localparam int unsigned RecordMetricW = 16;
  localparam int unsigned ConfidenceW = 12;
  localparam int unsigned LlrWordAddrW = 5;

  // RECORDS
  localparam int unsigned RecordW = 256;
  localparam int unsigned BeatW = 128;
  localparam int unsigned DescBeats = 16;

  // REGISTER OFFSETS
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegStatus = 12'h008;
  localparam logic [11:0] RegRingBaseLo = 12'h010;
  localparam logic [11:0] RegRingBaseHi = 12'h014;
  localparam logic [11:0] RegRingSize = 12'h018;
  localparam logic [11:0] RegRingHead = 12'h01C;
  localparam logic [11:0] RegRingTail = 12'h020;
  localparam logic [11:0] RegIrqStatus = 12'h024;
  localparam logic [11:0] RegIrqEnable = 12'h028;
  localparam logic [11:0] RegStreamTimeout = 12'h02C;
  localparam logic [11:0] RegError = 12'h030;
  localparam logic [11:0] RegCntJobs = 12'h040;
  localparam logic [11:0] RegCntRecords = 12'h044;
  localparam logic [11:0] RegCntPasses = 12'h048;
  localparam logic [11:0] RegCntMalformed = 12'h04C;
  localparam logic [11:0] RegCntStreamErrors = 12'h050;
  localparam logic [11:0] RegCntOsdAttempts = 12'h054;
  localparam logic [11:0] RegCntOsdPasses = 12'h058;
  localparam logic [11:0] RegCntEscalations = 12'h05C;
  localparam logic [11:0] RegCntRejections = 12'h060;
  localparam logic [11:0] RegOsdAccept = 12'h080;  // threshold and floor of class c at 8c, 8c + 4
  localparam logic [11:0] RegEscThreshold = 12'h100;  // class c at 4c
  localparam logic [11:0] RegRejectThreshold = 12'h140;  // class r at 4r
  localparam logic [11:0] RegPbchFloor = 12'h190;
  localparam logic [31:0] BlockId = 32'h5257_4231;

  // IRQ BITS
  localparam int unsigned IrqJobDone = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqStream = 2;
  localparam int unsigned IrqMalformed = 3;
  localparam int unsigned IrqW = 4;

  // CODES
  typedef enum logic [3:0] {
    OUTCOME_FAIL     = 4'd0,
    OUTCOME_PASS     = 4'd1,
    OUTCOME_INVALID  = 4'd2,
    OUTCOME_UNDERRUN = 4'd3,
    OUTCOME_ABORTED  = 4'd4
  } outcome_e;

  typedef enum logic [2:0] {
    COMPLETION_OK        = 3'd0,
    COMPLETION_MALFORMED = 3'd1,
    COMPLETION_ABORTED   = 3'd2
  } completion_e;

  typedef enum logic [3:0] {
    ENGINE_ERROR_NONE        = 4'd0,
    ENGINE_ERROR_DESC_READ   = 4'd1,
    ENGINE_ERROR_STATUS_ADDR = 4'd2,
    ENGINE_ERROR_WRITE       = 4'd3
  } engine_error_e;

  // Header faults give MALFORMED, candidate faults give INVALID.
  localparam logic [7:0] CheckNone = 8'h00;
  localparam logic [7:0] CheckCandCount = 8'h01;
  localparam logic [7:0] CheckRntiCount = 8'h02;
  localparam logic [7:0] CheckCceCount = 8'h03;
  localparam logic [7:0] CheckResultAlign = 8'h04;
  localparam logic [7:0] CheckLevel = 8'h10;
  localparam logic [7:0] CheckSize = 8'h11;
  localparam logic [7:0] CheckCceRange = 8'h12;
  localparam logic [7:0] CheckRntiMask = 8'h13;
  localparam logic [7:0] CheckKOverE = 8'h14;
  localparam logic [7:0] CheckFifthSize = 8'h15;
  localparam logic [7:0] CheckCellId = 8'h16;
  localparam logic [7:0] CheckPbchRepeat = 8'h17;
  localparam logic [7:0] NoCandidate = 8'hFF;

  typedef enum logic [1:0] {
    RM_REPETITION = 2'd0,
    RM_PUNCTURE   = 2'd1,
    RM_SHORTEN    = 2'd2
  } rm_mode_e;

  typedef enum logic [1:0] {
    POS_FROZEN  = 2'd0,
    POS_PAYLOAD = 2'd1,
    POS_CRC     = 2'd2
  } pos_kind_e;

  // OSD ACCEPTANCE
  // Class 2*log2(AL) + (A > 40) of an OSD code, each with its own threshold and floor
  localparam int unsigned OsdClasses = 10;
  localparam int unsigned OsdClassW = 4;
  localparam int unsigned OsdClassSplitA = 40;
  localparam int unsigned OsdThresholdW = 16;
  localparam int unsigned OsdFloorW = 20;

  typedef struct packed {
    logic [OsdFloorW-1:0]     floor;
    logic [OsdThresholdW-1:0] threshold;
  } osd_accept_t;

  // Reset values, the recommended settings of the last OSD target run, by class
  localparam osd_accept_t [OsdClasses-1:0] OsdAcceptReset = '{
      0: '{floor: 20'd128, threshold: 16'd3776},  // AL1, A <= 40
      1: '{floor: 20'd128, threshold: 16'd1344},  // AL1, A > 40
      2: '{floor: 20'd128, threshold: 16'd11264},  // AL2
      3: '{floor: 20'd128, threshold: 16'd8576},
      4: '{floor: 20'd128, threshold: 16'd18048},  // AL4
      5: '{floor: 20'd128, threshold: 16'd16128},
      6: '{floor: 20'd128, threshold: 16'd19136},  // AL8
      7: '{floor: 20'd128, threshold: 16'd17344},
      8: '{floor: 20'd128, threshold: 16'd19456},  // AL16
      9: '{floor: 20'd128, threshold: 16'd17792}
  };

  // ADAPTIVE LIST ESCALATION
  localparam int unsigned ListLanes = 4;  // lanes of two slots in a two-path decode
  localparam int unsigned ListLaneW = 2;
  localparam int unsigned EscThresholdW = 16;

  // Reset values, the recommended settings of the escalation threshold run, by class
  localparam logic [OsdClasses-1:0][EscThresholdW-1:0] EscThresholdReset = '{
      9: 16'd2300,  // AL16, A > 40
      8: 16'd2654,  // AL16, A <= 40
      7: 16'd1557,
      6: 16'd1826,  // AL8
      5: 16'd923,
      4: 16'd1128,  // AL4
      3: 16'd308,
      2: 16'd448,  // AL2
      1: 16'd66,
      0: 16'd155  // AL1
  };

  // EARLY REJECTION
  // A decode of class r is rejected at node end j when offset * 2^22 > limit, where
  // limit = S * (BASE * 2^6 + SLOPE * F_j), BASE unsigned 0.16 and SLOPE unsigned 0.22. A BASE of
  // all ones turns the test off.
  localparam int unsigned RejectClasses = 20;
  localparam int unsigned RejectClassW = 5;
  localparam int unsigned RejectBaseW = 16;
  localparam int unsigned RejectSlopeW = 16;
  localparam int unsigned RejectBaseFractionW = 16;
  localparam int unsigned RejectSlopeFractionW = 22;
  localparam int unsigned RejectBaseShift = RejectSlopeFractionW - RejectBaseFractionW;
  localparam int unsigned SoftSumW = 16;
  localparam int unsigned FrozenCountW = 10;  // counted frozen positions, of a node or a program
  localparam int unsigned RejectLimitW = 42;
  localparam logic [RejectBaseW-1:0] RejectBaseOff = '1;

  typedef struct packed {
    logic [RejectSlopeW-1:0] slope;
    logic [RejectBaseW-1:0]  base;
  } reject_threshold_t;

  // Reset values, the recommended settings of the rejection threshold run, by class
  localparam reject_threshold_t [RejectClasses-1:0] RejectThresholdReset = '{
      19: '{slope: 16'd693, base: 16'd3924},  // AL16, A' 73 to 140
      18: '{slope: 16'd304, base: 16'd8034},  // AL16, A' 41 to 72
      17: '{slope: 16'd1406, base: 16'd1203},  // AL16, A' 25 to 40
      16: '{slope: 16'd1581, base: 16'd741},  // AL16, A' 12 to 24
      15: '{slope: 16'd780, base: 16'd5929},
      14: '{slope: 16'd1779, base: 16'd1319},
      13: '{slope: 16'd2002, base: 16'd737},
      12: '{slope: 16'd2252, base: 16'd253},  // AL8
      11: '{slope: 16'd2252, base: 16'd3525},
      10: '{slope: 16'd2850, base: 16'd3544},
      9: '{slope: 16'd2850, base: 16'd5002},
      8: '{slope: 16'd3607, base: 16'd3496},  // AL4
      7: '{slope: 16'd2533, base: 16'd1378},
      6: '{slope: 16'd4058, base: 16'd3449},
      5: '{slope: 16'd6500, base: 16'd2638},
      4: '{slope: 16'd11713, base: 16'd242},  // AL2
      3: '{slope: 16'd4058, base: 16'd269},
      2: '{slope: 16'd4058, base: 16'd1356},
      1: '{slope: 16'd6500, base: 16'd933},
      0: '{slope: 16'd8226, base: 16'd3988}  // AL1
  };

  function automatic logic [RejectClassW-1:0] reject_class(input logic [AlW-1:0] al_log2,
                                                           input logic [SizeW-1:0] dci_size);
    logic [1:0] band;
    band = (dci_size > SizeW'(72)) ? 2'd3 : (dci_size > SizeW'(40)) ? 2'd2 :
        (dci_size > SizeW'(24)) ? 2'd1 : 2'd0;
    return (RejectClassW'(al_log2) << 2) | RejectClassW'(band);
  endfunction

  // PBCH
  localparam int unsigned CellIdW = 10;
  localparam int unsigned MaxCellId = 1007;
  localparam int unsigned PbchSlots = 8;
  localparam int unsigned PbchA = 32;
  localparam logic [AlW-1:0] PbchAlLog2 = 3'd3;
  localparam logic [SoftSumW-1:0] PbchFloorReset = 16'd3123;

  function automatic logic [OsdClassW-1:0] osd_class(input logic [AlW-1:0] al_log2,
                                                     input logic [SizeW-1:0] dci_size);
    return (OsdClassW'(al_log2) << 1) | OsdClassW'(dci_size > SizeW'(OsdClassSplitA));
  endfunction

  // REGISTER CONFIGURATION
  typedef struct packed {
    logic                         enable;
    logic [HostAddrW-1:0]         ring_base;
    logic [3:0]                   ring_size_log2;
    logic [RingIndexW-1:0]        ring_tail;
    logic [TimeoutW-1:0]          stream_timeout;
    osd_accept_t [OsdClasses-1:0] osd_accept;
    logic [OsdClasses-1:0][EscThresholdW-1:0] esc_threshold;
    reject_threshold_t [RejectClasses-1:0] reject_threshold;
    logic [SoftSumW-1:0]                   pbch_floor;
  } cfg_t;

  // One completed job, for the counters and interrupt bits
  typedef struct packed {
    logic             stream_error;
    logic             malformed;
    logic [CandW-1:0] records;
    logic [7:0]       passes;
    logic [7:0]       osd_attempts;
    logic [7:0]       osd_passes;
    logic [7:0]       escalations;
    logic [7:0]       rejections;
  } job_event_t;

  // DESCRIPTOR
  typedef struct packed {
    logic [MaxRnti-1:0][RntiW-1:0] rnti;
    logic [HostAddrW-1:0]          status_addr;
    logic [HostAddrW-1:0]          result_addr;
    logic [OccasionW-1:0]          occasion;
    logic [31:0]                   cycle_budget;
    logic [7:0]                    osd_rnti_mask;
    logic                          pbch;
    logic                          early_reject;
    logic                          adaptive;
    logic                          dup_enable;
    logic                          osd_enable;
    logic [3:0]                    num_rnti;
    logic [7:0]                    num_cand;
    logic [7:0]                    num_cce;
    logic [15:0]                   job_tag;
  } desc_header_t;

  // Candidate entry after the checks, check_code 0 when valid. A PBCH block reads as a 32-bit
  // candidate at AL8 with RNTI mask 1, with its cell ID and L_max flag.
  typedef struct packed {
    logic               lmax64;
    logic [CellIdW-1:0] cell_id;
    logic [7:0]         check_code;
    logic [MaxRnti-1:0] rnti_mask;
    logic [SizeW-1:0]   dci_size;
    logic [AlW-1:0]     al_log2;
    logic [7:0]         first_cce;
  } cand_entry_t;

  typedef struct packed {
    logic sync;
    logic overrun;
    logic timeout;
    logic underrun;
  } stream_flags_t;

  // ENGINE TO SOFT BUFFER
  typedef struct packed {
    logic [OccasionW-1:0] occasion;
    logic                 malformed;
    logic [CceW-1:0]      num_cce;
    logic                 bank;
  } bind_t;

  typedef struct packed {
    logic [CceW-1:0] cce_arrived;
    stream_flags_t   flags;
    logic            bank;
  } stream_done_t;

  // ENGINE TO SCHEDULER
  typedef struct packed {
    logic                          aborted;           // aborted before the hand-off
    logic [MaxRnti-1:0][RntiW-1:0] rnti;
    logic [31:0]                   cycle_budget;
    logic [CycleW-1:0]             start_cycle;
    logic [CycleW-1:0]             first_beat_cycle;  // cycle of the occasion's first beat
    logic [7:0]                    osd_rnti_mask;
    logic                          pbch;
    logic                          early_reject;
    logic                          adaptive;
    logic                          dup_enable;
    logic                          osd_enable;
    logic [CceW-1:0]               cce_arrived;
    logic [CandW-1:0]              num_cand;
    logic                          parity;
  } job_ctx_t;

  // DUPLICATE REMOVAL
  localparam int unsigned DupHashW = 16;

  // Compact form of one record, compared before any payload is read
  typedef struct packed {
    logic [DupHashW-1:0]    hash;
    logic [ConfidenceW-1:0] confidence;
    logic [RntiIndexW-1:0]  rnti_index;
    logic [CceW-1:0]        cce_end;     // one past the last CCE
    logic [CceW-1:0]        first_cce;
    logic [AlW-1:0]         al_log2;
    logic [SizeW-1:0]       dci_size;
    logic                   osd;
    logic                   pass;
  } dup_key_t;

  typedef struct packed {
    logic enable;
    logic parity;
  } dup_start_t;

  typedef struct packed {
    logic       aborted;
    logic [7:0] rejections;
    logic [7:0] escalations;
    logic [7:0] duplicates;
    logic [7:0] osd_passes;
    logic [7:0] osd_attempts;
    logic [7:0] passes;
    logic       parity;
  } job_result_t;

  // RECORDS, word 0 in the low bits as in memory
  typedef struct packed {
    logic [4:0]               reserved7b;
    logic [AlW-1:0]           al_log2;
    logic [SizeW-1:0]         dci_size;
    logic [7:0]               check_code;
    logic [1:0]               reserved7a;
    logic [CandW-1:0]         kept_index;
    logic [3:0]               reserved6;
    logic [ConfidenceW-1:0]   confidence;
    logic [RecordMetricW-1:0] metric;
    logic [RntiW-1:0]         rnti_value;
    logic [1:0]               reserved5;
    logic                     rejected;
    logic                     escalated;
    logic                     two_path;
    logic [RntiIndexW-1:0]    rnti_index;
    logic                     osd_skipped;
    logic                     multiple_match;
    logic                     duplicate;
    logic                     osd;
    outcome_e                 outcome;
    logic [PayloadW-1:0]      payload;
  } result_record_t;

  typedef struct packed {
    logic [95:0]           reserved5_7;
    logic [7:0]            rejections;
    logic [7:0]            escalations;
    logic [RingIndexW-1:0] ring_index;
    logic [CycleW-1:0]     cycles;
    logic [7:0]            duplicates;
    logic [7:0]            osd_passes;
    logic [7:0]            osd_attempts;
    logic [7:0]            passes;
    logic [CceW-1:0]       cce_arrived;
    logic [7:0]            num_cand;
    logic [7:0]            check_index;
    logic [7:0]            check_code;
    logic [2:0]            reserved0b;
    logic                  write_error;
    stream_flags_t         flags;
    logic [4:0]            reserved0a;
    completion_e           completion;
    logic [15:0]           job_tag;
  } status_record_t;

  // ENGINE TO RESULT WRITER
  typedef struct packed {
    status_record_t       status;
    logic [CycleW-1:0]    start_cycle;
    logic [HostAddrW-1:0] status_addr;
    logic [HostAddrW-1:0] result_addr;
    logic [CandW-1:0]     num_records;
    logic                 parity;
  } writeback_t;

  typedef struct packed {
    logic status_error;
    logic record_error;
    logic parity;
  } writeback_done_t;

  // CODE CONSTRUCTION
  typedef struct packed {
    logic [CrcW-1:0]   crc_offset;
    rm_mode_e          rm_mode;
    logic [NLog2W-1:0] n_log2;
    logic [EW-1:0]     e;
    logic [KW-1:0]     k;
    logic [SizeW-1:0]  a_padded;
    logic [SizeW-1:0]  dci_size;
    logic [AlW-1:0]    al_log2;
  } code_params_t;

  typedef struct packed {
    logic                 osd_parity;  // OSD table destination
    logic [OsdEntryW-1:0] osd_entry;
    logic                 osd_write;   // eligible pair of an OSD job
    logic                 zero_preset; // PBCH, CRC from 24 zeros
    logic [AlW-1:0]       al_log2;
    logic [SizeW-1:0]     dci_size;
    logic [SlotW-1:0]     slot;
  } construct_req_t;

  typedef struct packed {
    code_params_t     params;
    logic [SlotW-1:0] slot;
  } construct_done_t;

  typedef struct packed {
    pos_kind_e  kind;
    logic [7:0] index;
  } pos_entry_t;

  // Position with its CRC contribution: r_k for payload bit k, bit t for CRC bit t, 0 when frozen
  localparam int unsigned PosLanes = 4;

  typedef struct packed {
    logic [CrcW-1:0] row;
    pos_entry_t      entry;
  } pos_row_t;

  // SOFT BUFFER GATHER AND RATE RECOVERY
  typedef struct packed {
    logic [AlW-1:0] al_log2;
    logic [6:0]     first_cce;
    logic           bank;
  } gather_req_t;

  typedef struct packed {
    logic [ListLaneW-1:0] lane;  // channel LLRs at lane * N in the half
    logic              osd;      // LLRs to the OSD buffer instead of a channel half
    rm_mode_e          rm_mode;
    logic [NLog2W-1:0] n_log2;
    logic [EW-1:0]     e;
    logic              half;
  } recover_req_t;

  // DECODE PATH
  // A two-path decode runs the lanes of lane_valid, lane g reading its root at g * N in the half
  // with lane_mask[g] as its union mask. An eight-path decode reads its root at lane * N, and
  // with early_reject it is tested against reject_threshold and the S of its values.
  typedef struct packed {
    logic                                    pbch;          // PASS needs soft_sum >= pbch_floor
    logic [SoftSumW-1:0]                     pbch_floor;
    logic                                    early_reject;
    reject_threshold_t                       reject_threshold;
    logic [SoftSumW-1:0]                     soft_sum;
    logic [ListLanes-1:0][SoftSumW-1:0]      lane_soft_sum;  // S of each two-path lane
    logic [EscThresholdW-1:0]                esc_threshold;
    logic                                    two_path;
    logic [ListLanes-1:0]                    lane_valid;
    logic [ListLanes-1:0][MaxRnti-1:0]       lane_mask;
    logic [ListLaneW-1:0]                    lane;
    logic [MaxRnti-1:0][RntiW-1:0] rnti;
    logic [MaxRnti-1:0]            union_mask;
    code_params_t                  params;
    logic [SlotW-1:0]              slot;
    logic                          half;
  } decode_req_t;

  typedef struct packed {
    logic                     rejected;
    logic [PayloadW-1:0]      payload;
    logic [ConfidenceW-1:0]   confidence;
    logic [RecordMetricW-1:0] metric;
    logic [RntiW-1:0]         rnti_value;
    logic [RntiIndexW-1:0]    rnti_index;
    logic                     multiple_match;
    logic                     pass;
  } member_result_t;

  // JOB ENGINE
  localparam int unsigned CandPerBeat = 4;

  typedef enum logic [2:0] {
    JOB_FREE   = 3'd0,
    JOB_FETCH  = 3'd1,
    JOB_BIND   = 3'd2,
    JOB_STREAM = 3'd3,
    JOB_READY  = 3'd4,
    JOB_SCHED  = 3'd5,
    JOB_DONE   = 3'd6,
    JOB_WRITE  = 3'd7
  } job_state_e;

  // Outcome of one descriptor's checks, cand_index 0xFF when no candidate failed
  typedef struct packed {
    logic       read_error;
    logic       status_misaligned;
    logic [7:0] header_code;
    logic [7:0] cand_code;
    logic [7:0] cand_index;
  } desc_check_t;

  // DECODE PATH UNITS
  localparam int unsigned ChunkW = 3;
  localparam int unsigned ChildW = 2 * Paths;

  // NODE PROGRAM
  localparam int unsigned MaxNodes = 64;  // 50 at most over every allowed pair
  localparam int unsigned NodeIndexW = 6;
  localparam int unsigned MaxFastLog2 = 5;  // RATE1, REP and SPC up to 32 positions

  typedef enum logic [1:0] {
    NODE_RATE0 = 2'd0,
    NODE_RATE1 = 2'd1,
    NODE_REP   = 2'd2,
    NODE_SPC   = 2'd3
  } node_kind_e;

  typedef struct packed {
    logic [FrozenCountW-1:0] frozen_count;  // counted frozen positions of the node
    node_kind_e              kind;
    logic [NLog2W-1:0]       size_log2;
    logic [PosW-1:0]         first;
    logic                    last;
  } node_entry_t;

  // One fast node to decode, as the sequencer walks toward it
  typedef struct packed {
    logic [FrozenCountW-1:0] frozen_count;
    node_kind_e              kind;
    logic [NLog2W-1:0]       size_log2;
    logic [PosW-1:0]         first;
    logic [NLog2W-1:0]       entry_stage;  // stage of the first f or g toward the node
    logic                    last;
  } node_desc_t;

  // One lockstep f or g step on every path lane
  typedef struct packed {
    logic              g;
    logic              root;
    logic              leaf;        // writes the node's own stage
    logic              last_chunk;
    logic [NLog2W-1:0] stage;       // child stage written
    logic [ChunkW-1:0] chunk;
    node_desc_t        node;
  } tree_op_t;

  // Node LLRs of every path, one chunk of 32 values
  typedef struct packed {
    logic [FrozenCountW-1:0]             frozen_count;
    node_kind_e                          kind;
    logic [NLog2W-1:0]                   size_log2;
    logic [PosW-1:0]                     first;
    logic                                last;        // final node of the program
    logic                                last_chunk;
    logic [Paths-1:0][Pes-1:0][LlrW-1:0] llr;
  } leaf_event_t;

  // Node end: each slot takes the state of its source slot and its decided bits, repeated with
  // the node's period across 32 bits
  typedef struct packed {
    logic [Paths-1:0][Paths-1:0] source;
    logic [Paths-1:0][Pes-1:0]   decision;
  } clone_cmd_t;

  // OSD
  localparam int unsigned OsdMaxA = 56;
  localparam int unsigned OsdMsgW = 64;
  localparam int unsigned OsdCrcRows = 16;
  localparam int unsigned OsdFreeBits = 8;
  localparam int unsigned OsdEntries = 40;  // 20 for each job parity
  localparam int unsigned OsdTableWordW = 256;  // word of the OSD table store
  localparam int unsigned OsdMaxK = OsdMaxA + CrcW;
  localparam int unsigned MagW = 7;
  localparam int unsigned ScoreW = 17;

  // One pair's OSD table, written by construction into the store
  typedef struct packed {
    logic [OsdCrcRows-1:0][OsdMaxA-1:0] crc_rows;   // row t holds bit t of every r_k
    pos_entry_t [OsdMaxK-1:0]           info_kind;  // by information position, ascending
    logic [OsdMaxK-1:0][PosW-1:0]       info_pos;
    code_params_t                       params;
  } osd_table_t;

  typedef struct packed {
    logic [OsdEntryW-1:0] entry;
    logic                 parity;
  } osd_table_wr_t;

  // One attempt, handed to the OSD once its LLRs are in the OSD buffer
  typedef struct packed {
    logic [MaxRnti-1:0][RntiW-1:0] rnti;
    logic [MaxRnti-1:0]            rnti_mask;  // attempt RNTIs
    logic [OsdEntryW-1:0]          entry;
  } osd_start_t;

  // Outcome of one attempt RNTI, in ascending index, then done
  typedef struct packed {
    logic [OsdMaxA-1:0]    payload;
    logic [ScoreW-1:0]     score;
    logic [RntiIndexW-1:0] rnti_index;
    logic                  pass;
  } osd_rnti_result_t;

  // OSD QUEUE
  localparam int unsigned OsdFixedCost = 256 + 512;  // set-up and the write-back reserve
  localparam int unsigned OsdCostW = 13;

  // Pair and place of one decode, for the attempt's recovery and the members' records
  typedef struct packed {
    logic [SoftSumW-1:0]  soft_sum;   // S, for the PBCH floor on an OSD pass
    logic                 rejected;   // record flags of the decode's list outcome
    logic                 escalated;
    logic                 two_path;
    logic [OsdEntryW-1:0] entry;
    rm_mode_e             rm_mode;
    logic [NLog2W-1:0]    n_log2;
    logic [EW-1:0]        e;
    logic [SizeW-1:0]     dci_size;
    logic [AlW-1:0]       al_log2;
    logic [6:0]           first_cce;
    logic [CandW-1:0]     leader;     // lowest member, names the decode
  } osd_decode_t;

  // One member's list result, osd_mask is M & osd_rnti_mask of a failed member of an eligible
  // decode and 0 otherwise
  typedef struct packed {
    osd_decode_t        decode;
    logic [MaxRnti-1:0] osd_mask;
    logic [CandW-1:0]   index;
    logic               last;      // last member of its decode
  } osd_member_t;

  typedef struct packed {
    osd_decode_t        decode;
    logic [MaxRnti-1:0] rnti_mask;  // attempt RNTIs
  } osd_queue_entry_t;

  typedef struct packed {
    logic                          pbch;
    logic [MaxRnti-1:0][RntiW-1:0] rnti;
    logic [31:0]                   cycle_budget;
    logic [CycleW-1:0]             origin;        // cycle the budget counts from
    logic                          parity;
  } osd_job_t;

  // SCHEDULER PARTS
  localparam int unsigned CceIndexW = $clog2(MaxCce);  // first CCE of a decodable candidate

  typedef struct packed {
    logic [SizeW-1:0] dci_size;
    logic [AlW-1:0]   al_log2;
  } pair_key_t;

  // Job context and state, from the collect side to dispatch
  typedef struct packed {
    logic                          accept;         // hand-off cycle
    logic                          load;           // candidates being loaded
    logic                          run;
    logic                          aborted;
    logic                          parity;
    logic                          osd_enable;
    logic [7:0]                    osd_rnti_mask;
    logic [CandW-1:0]              num_cand;
    logic [CceW-1:0]               cce_arrived;
    logic [MaxRnti-1:0][RntiW-1:0] rnti;
  } sched_job_t;

  // Member collection, from the collect side to dispatch
  typedef struct packed {
    logic             idle;  // no member left to query
    logic             last;  // last member result taken
    logic             free;  // last decode of the slot's pair collected
    logic [SlotW-1:0] slot;  // slot of the collected decode
  } sched_collect_t;

  typedef struct packed {
    logic [MaxCand-1:0]                lmax64;   // PBCH blocks only
    logic [MaxCand-1:0][CellIdW-1:0]   cell_id;
    logic [MaxCand-1:0][MaxRnti-1:0]   mask;
    pair_key_t [MaxCand-1:0]           pair;
    logic [MaxCand-1:0][CceIndexW-1:0] cce;
  } sched_table_t;

  // Candidate taken from the engine, with a record to write at once when it cannot be decoded
  typedef struct packed {
    logic             done;        // every candidate of the job loaded
    logic             write;
    logic             invalid;
    logic [CandW-1:0] index;
    logic [7:0]       check_code;
    pair_key_t        pair;
  } sched_load_t;

  // Decode start and progress, with the started half's members
  typedef struct packed {
    logic               quiet;    // no dispatch work outstanding
    logic               start;
    logic               busy;
    logic               done;
    logic [MaxCand-1:0] members;
    logic [SlotW-1:0]   slot;
    logic               last;     // last decode of its pair
    logic [CandW-1:0]   leader;
    logic [ListLanes-1:0][SoftSumW-1:0] soft_sum;  // S of each lane's values
  } sched_decode_t;

  typedef struct packed {
    logic [2**SlotW-1:0][OsdEntryW-1:0] entry;
    code_params_t [2**SlotW-1:0]        params;
  } sched_slots_t;

  // CONSTRUCTION PARTS
  localparam int unsigned PermDepth = MaxK / 2;  // entries of each compacted interleaver table
  localparam int unsigned PermAddrW = $clog2(PermDepth);

  // Code of the pair being built, for the reliability walk and the scan
  typedef struct packed {
    logic [KW-1:0]     k;
    logic [EW-1:0]     e;
    logic [NLog2W-1:0] n_log2;
    rm_mode_e          rm_mode;
    logic [PosW-1:0]   puncture_count;  // N - E
    logic [PosW-1:0]   puncture_low;    // positions below it are pre-frozen
    logic [2:0]        subblock_shift;  // log2(N/32)
    logic [PosW-1:0]   subblock_mask;
    logic [SizeW-1:0]  dci_size;
    logic [SizeW-1:0]  a_padded;
  } construct_code_t;

  // Two positions of the scan, in ascending order
  typedef struct packed {
    logic             valid;
    logic [PosW-2:0]  pair;
    logic [1:0]       info;
    logic [KW-1:0]    count;  // information positions before the pair
    pos_entry_t [1:0] entry;  // odd position high
  } construct_scan_t;

  // CODE CONSTRUCTION ROMS
  typedef enum logic [1:0] {
    ROM_RELIABILITY      = 2'd0,
    ROM_INTERLEAVER      = 2'd1,
    ROM_SUBBLOCK_INVERSE = 2'd2,
    ROM_CRC_ROW          = 2'd3
  } construct_rom_e;

  // Payload fold for the duplicate keys, payload bits at and above A are always 0
  function automatic logic [DupHashW-1:0] payload_hash(input logic [PayloadW-1:0] payload);
    logic [DupHashW-1:0] hash;
    hash = '0;
    for (int unsigned i = 0; i < PayloadW; i++) begin
      hash[i%DupHashW] ^= payload[i];
    end
    return hash;
  endfunction

  // CANDIDATE SETS
  function automatic logic [MaxCand-1:0] lowest_one(input logic [MaxCand-1:0] vector);
    return vector & (~vector + MaxCand'(1));
  endfunction

  function automatic logic [CandW-1:0] one_hot_index(input logic [MaxCand-1:0] one_hot);
    logic [CandW-1:0] index;
    index = '0;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      if (one_hot[i]) index |= CandW'(i);
    end
    return index;
  endfunction

  function automatic pair_key_t pick_pair(input logic [MaxCand-1:0] one_hot,
                                          input pair_key_t [MaxCand-1:0] pairs);
    pair_key_t pair;
    pair = '0;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      pair |= pairs[i] & {$bits(pair_key_t) {one_hot[i]}};
    end
    return pair;
  endfunction

  function automatic logic [MaxRnti-1:0] pick_mask(input logic [MaxCand-1:0] one_hot,
                                                   input logic [MaxCand-1:0][MaxRnti-1:0] masks);
    logic [MaxRnti-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      mask |= masks[i] & {MaxRnti{one_hot[i]}};
    end
    return mask;
  endfunction

  function automatic logic [CceIndexW-1:0] pick_cce(input logic [MaxCand-1:0] one_hot,
                                                    input logic [MaxCand-1:0][CceIndexW-1:0] cces);
    logic [CceIndexW-1:0] cce;
    cce = '0;
    for (int unsigned i = 0; i < MaxCand; i++) begin
      cce |= cces[i] & {CceIndexW{one_hot[i]}};
    end
    return cce;
  endfunction

endpackage
