package cmb_regs_pkg;

  import cmb_pkg::*;

  localparam int unsigned INDEX_W = REG_ADDR_W - 2;
  localparam int unsigned NUM_EVENTS = 13;

  // word index of each register
  localparam logic [INDEX_W-1:0] IDX_ID = 10'h000;
  localparam logic [INDEX_W-1:0] IDX_CTRL = 10'h001;
  localparam logic [INDEX_W-1:0] IDX_RUN_CFG = 10'h002;
  localparam logic [INDEX_W-1:0] IDX_STATUS = 10'h003;
  localparam logic [INDEX_W-1:0] IDX_EVENT = 10'h004;
  localparam logic [INDEX_W-1:0] IDX_IRQ_EN = 10'h005;
  localparam logic [INDEX_W-1:0] IDX_BUDGET = 10'h006;
  localparam logic [INDEX_W-1:0] IDX_MASK = 10'h007;
  localparam logic [INDEX_W-1:0] IDX_SKIP = 10'h008;
  localparam logic [INDEX_W-1:0] IDX_ADDR_LO = 10'h009;
  localparam logic [INDEX_W-1:0] IDX_ADDR_HI = 10'h00A;
  localparam logic [INDEX_W-1:0] IDX_CMP_MASK0 = 10'h00B;
  localparam logic [INDEX_W-1:0] IDX_CMP_MASK1 = 10'h00C;
  localparam logic [INDEX_W-1:0] IDX_CMP_MASK2 = 10'h00D;
  localparam logic [INDEX_W-1:0] IDX_RUN_FAILS = 10'h00E;
  localparam logic [INDEX_W-1:0] IDX_CAP_INFO = 10'h00F;
  localparam logic [INDEX_W-1:0] IDX_CAP_EXP0 = 10'h010;
  localparam logic [INDEX_W-1:0] IDX_CAP_EXP1 = 10'h011;
  localparam logic [INDEX_W-1:0] IDX_CAP_EXP2 = 10'h012;
  localparam logic [INDEX_W-1:0] IDX_CAP_READ0 = 10'h013;
  localparam logic [INDEX_W-1:0] IDX_CAP_READ1 = 10'h014;
  localparam logic [INDEX_W-1:0] IDX_CAP_READ2 = 10'h015;
  localparam logic [INDEX_W-1:0] IDX_MACRO_FAIL = 10'h016;
  localparam logic [INDEX_W-1:0] IDX_PROTO_ERR = 10'h017;
  localparam logic [INDEX_W-1:0] IDX_FUSE_ERR = 10'h018;
  localparam logic [INDEX_W-1:0] IDX_PROG0 = 10'h020;
  localparam logic [INDEX_W-1:0] IDX_FAIL_CNT0 = 10'h040;
  localparam logic [INDEX_W-1:0] IDX_REPAIR0 = 10'h060;
  localparam logic [INDEX_W-1:0] IDX_ANA0 = 10'h080;
  localparam logic [INDEX_W-1:0] IDX_PROPOSAL0 = 10'h0A0;
  localparam logic [INDEX_W-1:0] IDX_TT_CTRL = 10'h0C0;
  localparam logic [INDEX_W-1:0] IDX_TT_LO = 10'h0C1;
  localparam logic [INDEX_W-1:0] IDX_TT_HI = 10'h0C2;
  localparam logic [INDEX_W-1:0] IDX_TT_STATUS = 10'h0C3;
  localparam logic [INDEX_W-1:0] IDX_TT_COUNT0 = 10'h0D0;
  localparam logic [INDEX_W-1:0] IDX_FENCE = 10'h0E0;
  localparam logic [INDEX_W-1:0] IDX_FENCE_SET = 10'h0E1;
  localparam logic [INDEX_W-1:0] IDX_FENCE_CLR = 10'h0E2;
  localparam logic [INDEX_W-1:0] IDX_MCE = 10'h0E3;
  localparam logic [INDEX_W-1:0] IDX_QSC_TIMEOUT = 10'h0E8;
  localparam logic [INDEX_W-1:0] IDX_SLICE_PERIOD = 10'h0E9;
  localparam logic [INDEX_W-1:0] IDX_ECC_THRESH = 10'h0EA;
  localparam logic [INDEX_W-1:0] IDX_DROPPED = 10'h0EB;
  localparam logic [INDEX_W-1:0] IDX_ECC_CNT0 = 10'h100;
  localparam logic [INDEX_W-1:0] IDX_ORIGIN0 = 10'h120;

  // read decode, by block of 32 words and by word in the block, ORIGIN being the last block
  localparam int unsigned BLOCK_SHIFT = 5;
  localparam int unsigned BLOCK_WORDS = 2 ** BLOCK_SHIFT;
  localparam int unsigned NUM_BLOCKS = 32'(IDX_ORIGIN0) / BLOCK_WORDS + 1;

  typedef struct packed {
    logic [NUM_BLOCKS-1:0]  block;
    logic [BLOCK_WORDS-1:0] word;
  } read_sel_t;

  function automatic read_sel_t read_select(logic [INDEX_W-1:0] index);
    read_sel_t sel;
    sel.block = NUM_BLOCKS'(1) << index[INDEX_W-1:BLOCK_SHIFT];
    sel.word  = BLOCK_WORDS'(1) << index[BLOCK_SHIFT-1:0];
    return sel;
  endfunction

  // event bits
  localparam int unsigned EV_RUN_DONE = 0;
  localparam int unsigned EV_RUN_FAIL = 1;
  localparam int unsigned EV_POST_DONE = 2;
  localparam int unsigned EV_POST_FAIL = 3;
  localparam int unsigned EV_CMD_REJECT = 4;
  localparam int unsigned EV_PROTO_ERR = 5;
  localparam int unsigned EV_FUSE_ERR = 6;
  localparam int unsigned EV_TT_FAIL = 7;
  localparam int unsigned EV_TT_PASS = 8;
  localparam int unsigned EV_REPAIR = 9;
  localparam int unsigned EV_ECC = 10;
  localparam int unsigned EV_FENCE = 11;
  localparam int unsigned EV_QSC_TIMEOUT = 12;

  // ctrl bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_RELEASE = 2;
  localparam int unsigned CTRL_LOCK = 3;

  // run_cfg bits
  localparam int unsigned CFG_STOP_ON_FAIL = 0;
  localparam int unsigned CFG_PHYS = 1;
  localparam int unsigned CFG_BUILTIN = 2;

  // tt_ctrl bits
  localparam int unsigned TT_SWEEP = 0;
  localparam int unsigned TT_TARGET = 4;
  localparam int unsigned TT_TARGET_GO = 12;

endpackage
