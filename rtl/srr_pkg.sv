// Sioule-RRU types and parameters

package srr_pkg;

  // Sizes
  localparam int unsigned NumCores = 2;
  localparam int unsigned NumContexts = 2;
  localparam int unsigned NumBanks = 2;
  localparam int unsigned DataWidth = 32;
  localparam int unsigned AddrWidth = 32;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned WordAddrWidth = AddrWidth - 2;
  localparam int unsigned PageWordAddrWidth = 10;
  localparam int unsigned RegIndexWidth = 5;
  localparam int unsigned AxiIdWidth = 4;

  // Journal
  localparam int unsigned JournalEntries = 128;
  localparam int unsigned SlotWidth = 7;
  localparam int unsigned InflightDepth = 4;
  localparam int unsigned PortQueueDepth = 4;
  localparam int unsigned LoadsPerCore = 2;

  // Hsiao codes
  localparam int unsigned JournalInfoWidth = WordAddrWidth + StrbWidth + 1 + DataWidth;
  localparam int unsigned JournalCheckWidth = 8;
  localparam int unsigned JournalCodeWidth = JournalInfoWidth + JournalCheckWidth;
  localparam int unsigned JournalRamWidth = DataWidth + JournalCheckWidth;
  localparam int unsigned CheckpointCheckWidth = 7;
  localparam int unsigned CheckpointCodeWidth = DataWidth + CheckpointCheckWidth;
  localparam int unsigned TagInfoWidth = WordAddrWidth + StrbWidth + 1;
  localparam int unsigned TagCheckWidth = 7;

  // Drain
  localparam int unsigned DrainOutstanding = 8;
  localparam int unsigned DrainBurstMax = 4;

  // Checkpoint and restore
  localparam int unsigned CheckpointWords = 32;
  localparam int unsigned RestoreBeats = CheckpointWords / 2;
  localparam int unsigned StaggerCycles = 2;

  // Sequencer
  localparam int unsigned IntervalWidth = 11;
  localparam int unsigned IntervalMin = 16;
  localparam int unsigned IntervalMax = 1024;
  localparam int unsigned DeferralCycles = 8;
  localparam int unsigned RetryWidth = 4;
  localparam logic [IntervalWidth-1:0] IntervalReset = IntervalWidth'(256);
  localparam int unsigned OccupancyWidth = SlotWidth + 1;
  localparam int unsigned NumRegions = 4;
  localparam int unsigned PageNumberWidth = AddrWidth - 12;

  // AXI response codes
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  // Memory types on the memory port; neither is bufferable, so every B comes from the memory
  // itself and a device write is ordered behind the writes before it
  localparam logic [3:0] AxiCacheNormal = 4'b0010;
  localparam logic [3:0] AxiCacheDevice = 4'b0000;

  // Widest transfer, one 32-bit word
  localparam logic [2:0] AxiSizeWord = 3'd2;

  // AXI burst types
  localparam logic [1:0] AxiBurstFixed = 2'b00;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // Memory-port AXI IDs
  localparam logic [AxiIdWidth-1:0] MemWriteId = '0;
  localparam logic [AxiIdWidth-1:0] MemReadIdBase = AxiIdWidth'(1);

  typedef logic [DataWidth-1:0] srr_word_t;
  typedef logic [AddrWidth-1:0] srr_addr_t;
  typedef logic [WordAddrWidth-1:0] srr_word_addr_t;
  typedef logic [StrbWidth-1:0] srr_strb_t;
  typedef logic [SlotWidth-1:0] srr_slot_t;
  typedef logic [RegIndexWidth-1:0] srr_reg_index_t;

  typedef enum logic {
    MODE_LOCKSTEP = 1'b0,
    MODE_SPLIT    = 1'b1
  } srr_mode_e;

  // AXI4 channels
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    srr_addr_t             addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
  } srr_axi_ax_t;

  typedef struct packed {
    srr_word_t data;
    srr_strb_t strb;
    logic      last;
  } srr_axi_w_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [1:0]            resp;
  } srr_axi_b_t;

  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    srr_word_t             data;
    logic [1:0]            resp;
    logic                  last;
  } srr_axi_r_t;

  typedef struct packed {
    logic        aw_valid;
    srr_axi_ax_t aw;
    logic        w_valid;
    srr_axi_w_t  w;
    logic        b_ready;
    logic        ar_valid;
    srr_axi_ax_t ar;
    logic        r_ready;
  } srr_axi_req_t;

  typedef struct packed {
    logic       aw_ready;
    logic       w_ready;
    logic       b_valid;
    srr_axi_b_t b;
    logic       ar_ready;
    logic       r_valid;
    srr_axi_r_t r;
  } srr_axi_rsp_t;

  // APB4
  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [11:0] paddr;
    srr_word_t   pwdata;
    srr_strb_t   pstrb;
    logic [2:0]  pprot;
  } srr_apb_req_t;

  typedef struct packed {
    logic      pready;
    srr_word_t prdata;
    logic      pslverr;
  } srr_apb_rsp_t;

  // Core commit record
  typedef struct packed {
    logic           valid;
    srr_addr_t      pc;
    srr_addr_t      next_pc;
    srr_word_t      insn;
    srr_reg_index_t rd;
    srr_word_t      rd_value;
    logic           store_valid;
    srr_addr_t      store_addr;
    srr_word_t      store_data;
    srr_strb_t      store_strb;
    logic           trap;
  } srr_commit_t;

  // Restore port toward a core; index 0 of a beat carries the PC
  typedef struct packed {
    logic           abort;
    logic           halt;
    logic           beat_valid;
    srr_reg_index_t beat_index_a;
    srr_word_t      beat_value_a;
    srr_reg_index_t beat_index_b;
    srr_word_t      beat_value_b;
    logic           restart;
    srr_addr_t      restart_pc;
  } srr_restore_t;

  // Beat and restart fields driven by the restore streamer
  typedef struct packed {
    logic           beat_valid;
    srr_reg_index_t beat_index_a;
    srr_word_t      beat_value_a;
    srr_reg_index_t beat_index_b;
    srr_word_t      beat_value_b;
    logic           restart;
    srr_addr_t      restart_pc;
  } srr_restore_beat_t;

  // Core-port request into the request pipeline
  typedef struct packed {
    logic           write;
    logic           device;
    srr_word_addr_t word_addr;
    srr_word_t      data;
    srr_strb_t      strb;
  } srr_mem_req_t;

  // Load answer toward a core port
  typedef struct packed {
    srr_word_t  data;
    logic [1:0] resp;
  } srr_load_rsp_t;

  // Store accepted on a core's AXI port, for the pending-store check
  typedef struct packed {
    srr_addr_t addr;
    srr_word_t data;
    srr_strb_t strb;
  } srr_store_record_t;

  // Journal tag flops of one entry
  typedef struct packed {
    logic                     written;
    logic                     validated;
    logic                     device;
    logic                     newer_open;
    logic                     newer_validated;
    srr_word_addr_t           word_addr;
    srr_strb_t                mask;
    logic [TagCheckWidth-1:0] check;
  } srr_tag_t;

  // Ring pointers of one context, as positions in its ring
  typedef struct packed {
    srr_slot_t head;
    srr_slot_t start;
    srr_slot_t tail;
    logic [OccupancyWidth-1:0] count;
    logic [OccupancyWidth-1:0] validated_count;
  } srr_ring_t;

  // Load handed from the match stage to forwarding
  typedef struct packed {
    logic           core;
    logic           device;
    srr_word_addr_t word_addr;
    srr_strb_t      lanes;
    srr_strb_t      inflight_lanes;
    srr_word_t      inflight_data;
    srr_slot_t      open_slot;
    srr_strb_t      open_mask;
  } srr_load_lookup_t;

  // Journal word as the decoders see it
  typedef struct packed {
    srr_word_addr_t word_addr;
    srr_strb_t      mask;
    logic           device;
    srr_word_t      data;
  } srr_journal_info_t;

  typedef struct packed {
    srr_journal_info_t            info;
    logic [JournalCheckWidth-1:0] check;
  } srr_journal_code_t;

  // Decoder verdict
  typedef enum logic [1:0] {
    ECC_CLEAN     = 2'd0,
    ECC_CORRECTED = 2'd1,
    ECC_DOUBLE    = 2'd2
  } srr_ecc_class_e;

  // Error causes
  typedef enum logic [3:0] {
    ERR_NONE            = 4'd0,
    ERR_COMMIT_MISMATCH = 4'd1,
    ERR_AXI_MISMATCH    = 4'd2,
    ERR_PARITY          = 4'd3,
    ERR_STORE_CHECK     = 4'd4,
    ERR_JOURNAL_SINGLE  = 4'd5,
    ERR_JOURNAL_DOUBLE  = 4'd6,
    ERR_TAG_PARITY      = 4'd7,
    ERR_CHECKPOINT_ECC  = 4'd8,
    ERR_JOURNAL_STATE   = 4'd9,
    ERR_DRAIN_RESPONSE  = 4'd10,
    ERR_RETRY_LIMIT     = 4'd11,
    ERR_SYSTEM_WINDOW   = 4'd12,
    ERR_DEVICE_REPLAY   = 4'd13
  } srr_error_cause_e;

  // Error report from a unit; validated names an error in validated data or state
  typedef struct packed {
    logic                         valid;
    srr_error_cause_e             cause;
    logic                         validated;
    logic                         uncorrectable;
    srr_addr_t                    addr;
    logic [JournalCheckWidth-1:0] syndrome;
  } srr_error_t;

  // Device region, base and size in 4 KiB pages
  typedef struct packed {
    logic [PageNumberWidth-1:0] base;
    logic [PageNumberWidth-1:0] size;
  } srr_region_t;

  // Configuration from the register block
  typedef struct packed {
    srr_mode_e                    mode;
    logic [IntervalWidth-1:0]     interval;
    logic [OccupancyWidth-1:0]    watermark;
    logic [RetryWidth-1:0]        retry_limit;
    srr_addr_t [NumCores-1:0]     boot_addr;
    srr_region_t [NumRegions-1:0] region;
  } srr_config_t;

  // Software commands, one-cycle pulses
  typedef struct packed {
    logic start;
    logic drain_request;
    logic resume;
    logic force_vp;
  } srr_command_t;

  // Validation-point triggers, for counters
  typedef enum logic [2:0] {
    VP_INTERVAL  = 3'd0,
    VP_WATERMARK = 3'd1,
    VP_DEVICE    = 3'd2,
    VP_SYSTEM    = 3'd3,
    VP_DRAIN     = 3'd4,
    VP_FORCE     = 3'd5
  } srr_vp_cause_e;

  // Context state as software sees it
  typedef enum logic [2:0] {
    CTX_HALTED    = 3'd0,
    CTX_RUNNING   = 3'd1,
    CTX_ABORTING  = 3'd2,
    CTX_RESTORING = 3'd3,
    CTX_DRAINING  = 3'd4,
    CTX_DRAINED   = 3'd5,
    CTX_ESCALATED = 3'd6
  } srr_ctx_state_e;

  // Counter and status events toward the register block
  typedef struct packed {
    logic [NumContexts-1:0] commit;
    logic [NumContexts-1:0] vp;
    srr_vp_cause_e [NumContexts-1:0] vp_cause;
    logic [NumContexts-1:0] rollback;
    srr_error_cause_e [NumContexts-1:0] rollback_cause;
    logic error;
    logic corrected;
    logic uncorrectable;
    logic drain_error;
    logic escalation;
  } srr_seq_events_t;

  // Self-test result slots of each code
  localparam int unsigned SelftestSlots = 8;
  localparam int unsigned SelftestJournalForward = 0;
  localparam int unsigned SelftestJournalDrain = 2;
  localparam int unsigned SelftestJournalMerge = 4;
  localparam int unsigned SelftestJournalRepair = 5;
  localparam int unsigned SelftestCheckpointFile = 0;

  // Self-test words broadcast to the checkers of each code
  typedef struct packed {
    logic              enable;
    srr_journal_code_t code;
    srr_journal_info_t pattern;
  } srr_st_journal_t;

  // The code word is laid out as the checkpoint file stores it, check bits above the data
  typedef struct packed {
    logic                           enable;
    logic [CheckpointCodeWidth-1:0] code;
    srr_word_t                      pattern;
  } srr_st_checkpoint_t;

  typedef struct packed {
    logic        enable;
    srr_commit_t leader;
    srr_commit_t follower;
  } srr_st_compare_t;

  // The response valids are those presented to core 1, which qualify its ready bits
  typedef struct packed {
    logic         enable;
    srr_axi_req_t leader;
    srr_axi_req_t follower;
    logic         b_valid;
    logic         r_valid;
  } srr_st_request_t;

  typedef struct packed {
    srr_st_journal_t    journal;
    srr_st_checkpoint_t checkpoint;
    srr_st_compare_t    compare;
    srr_st_request_t    request;
  } srr_selftest_t;

  // Verdict of one decoder under self-test
  typedef struct packed {
    srr_ecc_class_e               ecc_class;
    logic                         data_match;
    logic [JournalCheckWidth-1:0] syndrome;
  } srr_st_verdict_t;

  // Check bits of a journal tag
  typedef logic [TagCheckWidth-1:0] srr_tag_check_t;

  // Progress and result of the tag checker self-test
  typedef struct packed {
    logic [OccupancyWidth-1:0] count;
    srr_slot_t                 first;
    logic                      fail;
    logic                      done;
    logic                      busy;
  } srr_tag_status_t;

  // Index of the journal's in-flight store table
  typedef logic [$clog2(InflightDepth)-1:0] srr_inflight_index_t;

  // Request held in the journal's match stage. For a load the base fields carry the in-flight
  // bytes, for a store the contents of the newest in-flight store to the same word.
  typedef struct packed {
    logic                valid;
    logic                write;
    logic                device;
    logic                core;
    logic                ring;
    srr_word_addr_t      word_addr;
    srr_word_t           data;
    srr_strb_t           strb;
    srr_inflight_index_t entry;
    logic                base_hit;
    logic                base_final;
    srr_inflight_index_t base_entry;
    srr_slot_t           base_slot;
    srr_word_t           base_data;
    srr_strb_t           base_mask;
  } srr_match_stage_t;

  // Store past the journal's select stage. A store that still has to read keeps its own bytes
  // in info.data until the merge.
  typedef struct packed {
    logic                valid;
    logic                ring;
    logic                allocate;
    logic                read;
    srr_inflight_index_t entry;
    srr_slot_t           slot;
    srr_journal_info_t   info;
    srr_strb_t           strb;
  } srr_insert_stage_t;

  // A core-port burst or transfer wider than a word, answered SLVERR with no side effect
  function automatic logic srr_axi_unsupported(logic [7:0] len, logic [2:0] size);
    return (len != '0) || (size > AxiSizeWord);
  endfunction

  // Ring position to journal slot: lockstep uses every slot in order,
  // split gives ring p the slots of bank p
  function automatic srr_slot_t srr_ring_slot(srr_mode_e mode, logic ring, srr_slot_t position);
    if (mode == MODE_LOCKSTEP) begin
      return position;
    end
    return {position[SlotWidth-2:0], ring};
  endfunction

endpackage
