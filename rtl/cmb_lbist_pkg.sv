package cmb_lbist_pkg;

  // fixed limits of the register interface and the test-data ROM
  localparam int unsigned MAX_SEG = 8;
  localparam int unsigned MAX_NC = 64;
  localparam int unsigned MAX_SIG_W = 64;
  localparam int unsigned SEG_IDX_W = 3;
  localparam int unsigned LEN_W = 11;
  localparam int unsigned PAT_W = 16;
  localparam int unsigned ENTRY_IDX_W = 4;
  localparam int unsigned ENTRY_WORDS = 8;
  localparam int unsigned ENTRY_USED_WORDS = 6;
  localparam int unsigned WORD_IDX_W = 3;
  localparam int unsigned ROM_ADDR_W = SEG_IDX_W + ENTRY_IDX_W + WORD_IDX_W;
  localparam int unsigned PRPG_W = 32;
  localparam int unsigned GAP_W = 3;
  localparam int unsigned DIV_W = 4;
  localparam int unsigned RESET_CNT_W = 8;

  // configuration
  typedef struct packed {
    int unsigned num_seg;
    int unsigned num_chains;
    int unsigned l_max;
    logic [MAX_SEG-1:0][LEN_W-1:0] seg_len;
    int unsigned prpg_w;
    logic [PRPG_W-1:0] prpg_poly;
    int unsigned misr_w;
    logic [MAX_SIG_W-1:0] misr_poly;
    int unsigned entries;
    int unsigned reset_cycles;
    int unsigned fifo_depth;
    logic [31:0] idcode;
  } cmb_lbist_cfg_t;

  // four segments of 32 chains, longest chains as laid out in the engine
  localparam cmb_lbist_cfg_t LBIST_CFG_DEFAULT = '{
      num_seg: 4,
      num_chains: 32,
      l_max: 1024,
      seg_len: '{11'd1, 11'd1, 11'd1, 11'd1, 11'd544, 11'd1024, 11'd768, 11'd896},
      prpg_w: 32,
      prpg_poly: 32'h0040_0007,
      misr_w: 32,
      misr_poly: 64'h0000_0000_04C1_1DB7,
      entries: 4,
      reset_cycles: 16,
      fifo_depth: 4,
      idcode: 32'h1CB1_0001
  };

  // two segments of four chains for proofs and layout trials
  localparam cmb_lbist_cfg_t LBIST_CFG_SMALL = '{
      num_seg: 2,
      num_chains: 4,
      l_max: 8,
      seg_len: '{11'd1, 11'd1, 11'd1, 11'd1, 11'd1, 11'd1, 11'd5, 11'd8},
      prpg_w: 32,
      prpg_poly: 32'h0040_0007,
      misr_w: 32,
      misr_poly: 64'h0000_0000_04C1_1DB7,
      entries: 2,
      reset_cycles: 4,
      fifo_depth: 4,
      idcode: 32'h1CB1_0001
  };

  // unequal segments with more chains than MISR inputs, for simulation
  localparam cmb_lbist_cfg_t LBIST_CFG_MIXED = '{
      num_seg: 4,
      num_chains: 40,
      l_max: 64,
      seg_len: '{11'd1, 11'd1, 11'd1, 11'd1, 11'd64, 11'd23, 11'd1, 11'd9},
      prpg_w: 32,
      prpg_poly: 32'h0040_0007,
      misr_w: 32,
      misr_poly: 64'h0000_0000_04C1_1DB7,
      entries: 4,
      reset_cycles: 16,
      fifo_depth: 4,
      idcode: 32'h1CB1_0001
  };

  function automatic int unsigned seg_len(cmb_lbist_cfg_t cfg, int unsigned seg);
    return int'(cfg.seg_len[seg]);
  endfunction

  // run outcomes, also the status codes of the registers
  typedef enum logic [2:0] {
    OUT_NONE     = 3'd0,
    OUT_PASS     = 3'd1,
    OUT_FAIL     = 3'd2,
    OUT_NOT_RUN  = 3'd3,
    OUT_ABORTED  = 3'd4,
    OUT_DEFERRED = 3'd5
  } cmb_lbist_outcome_e;

  // who asked for a test
  typedef enum logic [1:0] {
    ORIGIN_POST  = 2'd0,
    ORIGIN_SLICE = 2'd1,
    ORIGIN_SW    = 2'd2
  } cmb_lbist_origin_e;

  // word 0 of an entry
  typedef struct packed {
    logic             valid;
    logic             last;
    logic [4:0]       reserved;
    logic             dump;
    logic             loc;
    logic [GAP_W-1:0] gap;
    logic [DIV_W-1:0] div;
    logic [PAT_W-1:0] patterns;
  } cmb_lbist_ctl_word_t;

  // decoded entry
  typedef struct packed {
    cmb_lbist_ctl_word_t  ctl;
    logic [PRPG_W-1:0]    seed;
    logic [MAX_NC-1:0]    mask;
    logic [MAX_SIG_W-1:0] signature;
  } cmb_lbist_entry_t;

  // test-data ROM, one 32-bit word per request
  typedef struct packed {
    logic                  valid;
    logic [ROM_ADDR_W-1:0] addr;
  } cmb_lbist_rom_req_t;

  typedef struct packed {
    logic        valid;
    logic        err;
    logic [31:0] data;
  } cmb_lbist_rom_rsp_t;

  // run request from the scheduler to the run control
  typedef struct packed {
    logic                   valid;
    cmb_lbist_origin_e      origin;
    logic [SEG_IDX_W-1:0]   seg;
    logic                   from_regs;
    logic [ENTRY_IDX_W-1:0] entry;
    logic                   held_in_reset;
  } cmb_lbist_run_req_t;

  // end of one run: every outcome, deferrals included, one cycle each
  typedef struct packed {
    logic                   valid;
    cmb_lbist_origin_e      origin;
    cmb_lbist_outcome_e     outcome;
    logic [SEG_IDX_W-1:0]   seg;
    logic [ENTRY_IDX_W-1:0] entry;
    logic                   from_regs;
    logic                   isolated;
    logic [MAX_SIG_W-1:0]   signature;
  } cmb_lbist_result_t;

  // test command from the run control to the pattern sequencer
  typedef struct packed {
    logic                 valid;
    logic [SEG_IDX_W-1:0] seg;
    logic [LEN_W-1:0]     len;
    logic [DIV_W-1:0]     div;
    logic [GAP_W-1:0]     gap;
    logic                 loc;
    logic [PAT_W-1:0]     patterns;
    logic                 dump;
    logic [PRPG_W-1:0]    seed;
    logic [MAX_NC-1:0]    mask;
    logic [MAX_SIG_W-1:0] signature;
  } cmb_lbist_seq_cmd_t;

  // head of the dump FIFO as the register file shows it
  typedef struct packed {
    logic              valid;
    logic [2:0]        count;
    logic [LEN_W-1:0]  index;
    logic [MAX_NC-1:0] slice;
  } cmb_lbist_dump_head_t;

  // register file inputs: state and events of the units
  typedef struct packed {
    cmb_lbist_result_t                   result;
    logic                                post_busy;
    logic                                logic_ready;
    logic                                post_done_evt;
    logic                                window;
    logic                                slice_busy;
    logic                                test_busy;
    logic [SEG_IDX_W-1:0]                test_seg;
    logic                                dump_busy;
    logic                                defer_inc;
    logic                                defer_evt;
    logic                                timeout_evt;
    logic [MAX_SEG-1:0][ENTRY_IDX_W-1:0] next_entry;
    cmb_lbist_dump_head_t                dump;
  } cmb_lbist_regs_in_t;

  // register file outputs: commands and settings
  typedef struct packed {
    logic                   start;
    logic [SEG_IDX_W-1:0]   run_seg;
    logic [ENTRY_IDX_W-1:0] run_entry;
    logic                   run_from_regs;
    logic                   abort;
    cmb_lbist_entry_t       entry;
    logic [23:0]            slice_period;
    logic                   slice_period_we;
    logic [15:0]            qsc_timeout;
    logic [MAX_SEG-1:0]     seg_en;
    logic                   dump_pop;
  } cmb_lbist_regs_out_t;

  // entry checks shared by the run control and the register file
  function automatic logic div_legal(logic [DIV_W-1:0] div);
    return div == 4'd1 || div == 4'd2 || div == 4'd4 || div == 4'd8;
  endfunction

  function automatic logic entry_legal(cmb_lbist_entry_t entry);
    return entry.ctl.valid && entry.seed != '0 && entry.ctl.patterns != '0 &&
        div_legal(entry.ctl.div) && entry.ctl.gap != '0;
  endfunction

endpackage
