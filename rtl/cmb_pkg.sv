package cmb_pkg;

  // configuration
  typedef struct packed {
    int unsigned num_hist;
    int unsigned num_hash;
    int unsigned num_huff;
    int unsigned hist_depth;
    int unsigned hash_depth;
    int unsigned huff_depth;
    int unsigned hist_width;
    int unsigned hash_width;
    int unsigned huff_width;
    int unsigned max_active;
    int unsigned fail_store;
    int unsigned prog_depth;
    logic [31:0] idcode;
  } cmb_cfg_t;

  localparam cmb_cfg_t CMB_CFG_DEFAULT = '{
      num_hist: 16,
      num_hash: 4,
      num_huff: 4,
      hist_depth: 2048,
      hash_depth: 1024,
      huff_depth: 512,
      hist_width: 72,
      hash_width: 64,
      huff_width: 36,
      max_active: 8,
      fail_store: 8,
      prog_depth: 16,
      idcode: 32'h1CB0_0001
  };

  // one history macro and no tables: the 8-word, 4-bit collar of the proofs
  localparam cmb_cfg_t CMB_CFG_PROOF = '{
      num_hist: 1,
      num_hash: 0,
      num_huff: 0,
      hist_depth: 8,
      hash_depth: 8,
      huff_depth: 8,
      hist_width: 4,
      hash_width: 4,
      huff_width: 4,
      max_active: 1,
      fail_store: 8,
      prog_depth: 16,
      idcode: 32'h1CB0_0001
  };

  // small top for layout trials and short simulations
  localparam cmb_cfg_t CMB_CFG_SMALL = '{
      num_hist: 2,
      num_hash: 1,
      num_huff: 1,
      hist_depth: 64,
      hash_depth: 32,
      huff_depth: 16,
      hist_width: 16,
      hash_width: 16,
      huff_width: 8,
      max_active: 2,
      fail_store: 8,
      prog_depth: 16,
      idcode: 32'h1CB0_0001
  };

  // fixed widths of the register interface and the test path
  localparam int unsigned MAX_MACROS = 32;
  localparam int unsigned MACRO_IDX_W = 5;
  localparam int unsigned ROW_W = 12;
  localparam int unsigned COL_W = 7;
  localparam int unsigned MAX_PWIDTH = 73;
  localparam int unsigned ELEM_W = 4;
  localparam int unsigned OPI_W = 2;
  localparam int unsigned FUSE_ROW_W = 11;
  localparam int unsigned FAIL_CNT_W = 8;
  localparam int unsigned RUN_FAIL_CNT_W = 16;
  localparam int unsigned SKIP_W = 16;
  localparam int unsigned BUDGET_W = 4;
  localparam int unsigned NUM_STREAMS_MAX = 8;
  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned MAX_HIST = 16;
  localparam int unsigned TT_WORD_W = 11;

  // cycles from an op on a collar's op input to its record output
  localparam int unsigned REC_LAT = 5;

  // cycles from a collar's record output to its capture load
  localparam int unsigned CAP_LAT = 4;

  localparam int unsigned ELEM_WORD_W = 14;

  function automatic int unsigned num_macros(cmb_cfg_t cfg);
    return cfg.num_hist + cfg.num_hash + cfg.num_huff;
  endfunction

  function automatic int unsigned num_streams(cmb_cfg_t cfg);
    return (cfg.num_hist + 1) / 2;
  endfunction

  function automatic int unsigned macro_depth(cmb_cfg_t cfg, int unsigned idx);
    if (idx < cfg.num_hist) return cfg.hist_depth;
    if (idx < cfg.num_hist + cfg.num_hash) return cfg.hash_depth;
    return cfg.huff_depth;
  endfunction

  function automatic int unsigned macro_width(cmb_cfg_t cfg, int unsigned idx);
    if (idx < cfg.num_hist) return cfg.hist_width;
    if (idx < cfg.num_hist + cfg.num_hash) return cfg.hash_width;
    return cfg.huff_width;
  endfunction

  function automatic int unsigned max_depth(cmb_cfg_t cfg);
    int unsigned d;
    d = cfg.hist_depth;
    if (cfg.num_hash != 0 && cfg.hash_depth > d) d = cfg.hash_depth;
    if (cfg.num_huff != 0 && cfg.huff_depth > d) d = cfg.huff_depth;
    return d;
  endfunction

  // logical row address width of a macro, physical adds the two spare rows
  function automatic int unsigned addr_width(int unsigned depth);
    return (depth <= 2) ? 1 : $clog2(depth);
  endfunction

  function automatic int unsigned test_addr_width(cmb_cfg_t cfg);
    return $clog2(max_depth(cfg) + 2);
  endfunction

  // collar modes
  typedef enum logic [1:0] {
    MODE_FUNC   = 2'd0,
    MODE_TRANSP = 2'd1,
    MODE_MARCH  = 2'd2,
    MODE_FENCED = 2'd3
  } cmb_mode_e;

  // data backgrounds
  typedef enum logic [1:0] {
    BG_SOLID   = 2'd0,
    BG_CHECKER = 2'd1,
    BG_ROW     = 2'd2,
    BG_COL     = 2'd3
  } cmb_bg_e;

  // one March element as stored and as taken from the constant table
  typedef struct packed {
    logic       last;
    cmb_bg_e    bg;
    logic [3:0] op_pol;
    logic [3:0] op_write;
    logic [1:0] nops_m1;
    logic       down;
  } cmb_elem_t;

  // test op as it reaches a collar
  typedef struct packed {
    logic              valid;
    logic              write;
    logic              pol;
    cmb_bg_e           bg;
    logic              phys;
    logic [ROW_W-1:0]  addr;
    logic [ELEM_W-1:0] elem;
    logic [OPI_W-1:0]  opi;
  } cmb_op_t;

  // result of one test read, from a collar's record stage
  typedef struct packed {
    logic              valid;
    logic              fail;
    logic              multi;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic [ELEM_W-1:0] elem;
    logic [OPI_W-1:0]  opi;
  } cmb_fail_rec_t;

  // words held by a collar's capture register
  typedef struct packed {
    logic [MAX_PWIDTH-1:0] expected;
    logic [MAX_PWIDTH-1:0] read;
  } cmb_cap_data_t;

  // repair state of one macro, also the fuse word layout
  typedef struct packed {
    logic                  row0_valid;
    logic [FUSE_ROW_W-1:0] row0;
    logic                  row1_valid;
    logic [FUSE_ROW_W-1:0] row1;
    logic                  col_valid;
    logic [COL_W-1:0]      col;
  } cmb_remap_t;

  // analyzer result of one macro
  typedef enum logic [1:0] {
    VERDICT_NONE    = 2'd0,
    VERDICT_CLEAN   = 2'd1,
    VERDICT_REPAIR  = 2'd2,
    VERDICT_UNREPAIRABLE = 2'd3
  } cmb_verdict_e;

  typedef struct packed {
    logic [1:0]   new_spares;
    logic         overflow;
    cmb_verdict_e verdict;
  } cmb_ana_t;

  // where the entries of a macro's repair state came from
  typedef struct packed {
    logic unrepairable;
    logic pending;
    logic col_field;
    logic row1_field;
    logic row0_field;
  } cmb_origin_t;
  // known defects of the spares of one macro
  typedef struct packed {
    logic                       col_many;
    logic [1:0]                 col_bad;
    logic [1:0][FUSE_ROW_W-1:0] col_row;
    logic [1:0]                 row_many;
    logic [1:0]                 row_bad;
    logic [1:0][COL_W-1:0]      row_col;
  } cmb_defect_t;

  // run request from the scheduler to the March engine
  typedef struct packed {
    logic [MAX_MACROS-1:0] mask;
    logic                  builtin;
    logic                  stop_on_fail;
    logic                  phys;
    logic                  software;
    logic [ROW_W-1:0]      addr_lo;
    logic [ROW_W-1:0]      addr_hi;
    logic [SKIP_W-1:0]     skip;
  } cmb_run_req_t;

  // first-fail capture as software reads it
  typedef struct packed {
    logic                   valid;
    logic [MACRO_IDX_W-1:0] macro;
    logic [ELEM_W-1:0]      elem;
    logic [OPI_W-1:0]       opi;
    logic [ROW_W-1:0]       addr;
    logic [MAX_PWIDTH-1:0]  expected;
    logic [MAX_PWIDTH-1:0]  read;
  } cmb_capture_t;

  // register access from the APB slave or the TAP bridge
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
  } cmb_bus_req_t;

  typedef struct packed {
    logic        err;
    logic [31:0] rdata;
  } cmb_bus_rsp_t;

  // status word published to the TAP side
  localparam int unsigned STATUS_W = 16;

  // diagnostic snapshot: run fail count and the capture
  localparam int unsigned DIAG_W = RUN_FAIL_CNT_W + $bits(cmb_capture_t);

  // register file inputs: status and events from the units
  typedef struct packed {
    logic                                  run_busy;
    logic                                  run_fail;
    logic                                  run_stopped;
    logic                                  run_aborted;
    logic                                  run_done_evt;
    logic [RUN_FAIL_CNT_W-1:0]             run_fails;
    logic                                  post_busy;
    logic                                  post_fail;
    logic                                  post_done_evt;
    logic                                  mem_ready;
    logic                                  wait_release;
    logic                                  fuse_busy;
    logic                                  fuse_err_evt;
    logic [MAX_MACROS-1:0]                 fuse_err;
    logic                                  start_ok;
    cmb_capture_t                          capture;
    logic [MAX_MACROS-1:0]                 macro_fail;
    logic [MAX_MACROS-1:0][FAIL_CNT_W-1:0] fail_cnt;
    logic [MAX_MACROS-1:0]                 proto_err_evt;
    cmb_remap_t [MAX_MACROS-1:0]           remap;
    cmb_elem_t [15:0]                      prog;
    cmb_ana_t [MAX_MACROS-1:0]             ana;
    cmb_remap_t [MAX_MACROS-1:0]           proposal;
    logic                                  tt_active;
    logic [MACRO_IDX_W-1:0]                tt_macro;
    logic [TT_WORD_W-1:0]                  tt_word;
    logic [MAX_HIST-1:0][15:0]             tt_passes;
    logic [MAX_HIST-1:0][7:0]              tt_skips;
    logic [MAX_HIST-1:0][7:0]              tt_fails;
    logic                                  tt_fail_evt;
    logic                                  tt_pass_evt;
    logic [NUM_STREAMS_MAX-1:0]            fence;
    logic                                  mce;
    logic                                  fence_evt;
    logic                                  repair_evt;
    logic                                  repair_busy;
    cmb_origin_t [MAX_MACROS-1:0]          origin;
    logic                                  ecc_evt;
    logic [MAX_MACROS-1:0][7:0]            ecc_cnt;
    logic                                  qsc_timeout_evt;
    logic [MAX_MACROS-1:0]                 dropped;
  } cmb_regs_in_t;

  // register file outputs: commands and settings
  typedef struct packed {
    logic                       start;
    cmb_run_req_t               run;
    logic [MAX_PWIDTH-1:0]      cmp_mask;
    logic                       abort_run;
    logic                       release_mem;
    logic                       lock;
    logic [BUDGET_W-1:0]        budget;
    logic                       prog_we;
    logic [3:0]                 prog_idx;
    cmb_elem_t                  prog_wdata;
    logic                       tt_sweep;
    logic [MACRO_IDX_W-1:0]     tt_target;
    logic                       tt_target_go;
    logic [TT_WORD_W-1:0]       tt_lo;
    logic [TT_WORD_W-1:0]       tt_hi;
    logic                       fence_set_we;
    logic [NUM_STREAMS_MAX-1:0] fence_set;
    logic                       fence_clr_we;
    logic [NUM_STREAMS_MAX-1:0] fence_clr;
    logic                       mce_clr;
    logic                       repair_we;
    logic [MACRO_IDX_W-1:0]     repair_idx;
    cmb_remap_t                 repair_wdata;
    logic [15:0]                qsc_timeout;
    logic                       slice_period_we;
    logic [23:0]                slice_period;
    logic [7:0]                 ecc_thresh;
  } cmb_regs_out_t;

  // expected bit of a test word
  function automatic logic bg_bit(cmb_bg_e bg, logic row_lsb, int unsigned col);
    logic col_lsb;
    col_lsb = col[0];
    case (bg)
      BG_SOLID:   return 1'b0;
      BG_CHECKER: return row_lsb ^ col_lsb;
      BG_ROW:     return row_lsb;
      default:    return col_lsb;
    endcase
  endfunction

  // March C-: up(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) up(r0)
  localparam int unsigned MARCH_CM_LEN = 6;
  localparam cmb_elem_t [MARCH_CM_LEN-1:0] MARCH_CM = '{
      '{
          last: 1'b1,
          bg: BG_SOLID,
          op_pol: 4'b0000,
          op_write: 4'b0000,
          nops_m1: 2'd0,
          down: 1'b0
      },
      '{
          last: 1'b0,
          bg: BG_SOLID,
          op_pol: 4'b0001,
          op_write: 4'b0010,
          nops_m1: 2'd1,
          down: 1'b1
      },
      '{
          last: 1'b0,
          bg: BG_SOLID,
          op_pol: 4'b0010,
          op_write: 4'b0010,
          nops_m1: 2'd1,
          down: 1'b1
      },
      '{
          last: 1'b0,
          bg: BG_SOLID,
          op_pol: 4'b0001,
          op_write: 4'b0010,
          nops_m1: 2'd1,
          down: 1'b0
      },
      '{
          last: 1'b0,
          bg: BG_SOLID,
          op_pol: 4'b0010,
          op_write: 4'b0010,
          nops_m1: 2'd1,
          down: 1'b0
      },
      '{
          last: 1'b0,
          bg: BG_SOLID,
          op_pol: 4'b0000,
          op_write: 4'b0001,
          nops_m1: 2'd0,
          down: 1'b0
      }
  };

endpackage
