package cmb_hub_pkg;

  // fixed limits of the register map and the record format
  localparam int unsigned MAX_ENG = 8;
  localparam int unsigned MAX_CHILD = 4;
  localparam int unsigned MAX_PORT = 2 * MAX_ENG + MAX_CHILD;
  localparam int unsigned MACROS = 24;
  localparam int unsigned ENG_IDX_W = 3;
  localparam int unsigned MACRO_IDX_W = 5;
  localparam int unsigned MAX_FUSE_WORDS = 256;
  localparam int unsigned FUSE_NEXT_W = 9;
  localparam int unsigned STORE_ADDR_W = 8;
  localparam int unsigned STORE_DATA_W = 34;
  localparam int unsigned PERIOD_W = 24;
  localparam int unsigned LOAD_ERR_W = 8;
  localparam int unsigned EVENT_W = 12;
  localparam int unsigned ENG_ADDR_W = 12;

  // configuration
  typedef struct packed {
    int unsigned neng;
    int unsigned nchild;
    int unsigned fuse_words;
    logic [31:0] idcode;
  } cmb_hub_cfg_t;

  localparam cmb_hub_cfg_t HUB_CFG_DEFAULT = '{
      neng: 8,
      nchild: 3,
      fuse_words: 256,
      idcode: 32'h1CB2_0001
  };

  // two engines, one child and a short array for proofs and layout trials
  localparam cmb_hub_cfg_t HUB_CFG_SMALL = '{
      neng: 2,
      nchild: 1,
      fuse_words: 16,
      idcode: 32'h1CB2_0001
  };

  function automatic int unsigned nport(cmb_hub_cfg_t cfg);
    return 2 * cfg.neng + cfg.nchild;
  endfunction

  function automatic int unsigned nword(cmb_hub_cfg_t cfg);
    return MACROS * cfg.neng;
  endfunction

  function automatic int unsigned fuse_addr_w(cmb_hub_cfg_t cfg);
    return $clog2(cfg.fuse_words);
  endfunction

  // identification and instruction codes
  localparam logic [31:0] HUB_ID = 32'h4855_4201;
  localparam logic [3:0] IR_HUBNET = 4'b0111;

  // record header, word 2k of pair k
  localparam int unsigned HDR_MARKER_LSB = 30;
  localparam int unsigned HDR_VOID_BIT = 29;
  localparam int unsigned HDR_RSVD_MSB = 28;
  localparam int unsigned HDR_RSVD_LSB = 16;
  localparam int unsigned HDR_ENG_LSB = 13;
  localparam int unsigned HDR_MACRO_LSB = 8;
  localparam logic [31:0] HDR_MARKER = 32'hC000_0000;
  localparam logic [31:0] HDR_VOID = 32'h2000_0000;
  localparam logic [7:0] CRC_POLY = 8'h07;
  localparam logic [7:0] CRC_INIT = 8'hFF;

  typedef struct packed {
    logic [1:0]             marker;
    logic                   void_bit;
    logic [12:0]            reserved;
    logic [ENG_IDX_W-1:0]   eng;
    logic [MACRO_IDX_W-1:0] macro;
    logic [7:0]             crc;
  } cmb_hub_header_t;

  // crc-8 over header bits 31:8 with marker and void taken as zero, then the repair word
  function automatic logic [7:0] record_crc(logic [ENG_IDX_W-1:0] eng,
                                            logic [MACRO_IDX_W-1:0] macro,
                                            logic [31:0] repair);
    logic [55:0] message;
    logic [7:0] crc;
    message = {3'b000, 13'd0, eng, macro, repair};
    crc = CRC_INIT;
    for (int i = 55; i >= 0; i--) begin
      crc = {crc[6:0], 1'b0} ^ ((crc[7] ^ message[i]) ? CRC_POLY : 8'h00);
    end
    return crc;
  endfunction

  function automatic cmb_hub_header_t record_header(logic [ENG_IDX_W-1:0] eng,
                                                    logic [MACRO_IDX_W-1:0] macro,
                                                    logic [31:0] repair);
    cmb_hub_header_t header;
    header.marker = 2'b11;
    header.void_bit = 1'b0;
    header.reserved = '0;
    header.eng = eng;
    header.macro = macro;
    header.crc = record_crc(eng, macro, repair);
    return header;
  endfunction

  // commands
  typedef enum logic [1:0] {
    CMD_NONE    = 2'd0,
    CMD_COLLECT = 2'd1,
    CMD_PROGRAM = 2'd2,
    CMD_RELOAD  = 2'd3
  } cmb_hub_cmd_e;

  // event bits of EVENT and IRQ_EN
  typedef enum int unsigned {
    EV_LOAD_DONE    = 0,
    EV_LOAD_ERR     = 1,
    EV_COLLECT_DONE = 2,
    EV_COLLECT_ERR  = 3,
    EV_CHANGED      = 4,
    EV_PROG_DONE    = 5,
    EV_PROG_FAIL    = 6,
    EV_FUSE_FULL    = 7,
    EV_PARITY_ERR   = 8,
    EV_CMD_REJECT   = 9,
    EV_LINK_REFUSED = 10,
    EV_LINK_LOST    = 11
  } cmb_hub_event_e;

  // one store access; valid is held until the grant
  typedef struct packed {
    logic                    valid;
    logic                    write;
    // a read by the server sets HELD on a parity error and clears it otherwise
    logic                    serve;
    // with a write, DIRTY is set only when the word changes or had a parity error
    logic                    set_dirty;
    logic                    clr_dirty;
    logic                    set_held;
    logic                    clr_held;
    logic [STORE_ADDR_W-1:0] addr;
    logic [31:0]             wdata;
  } cmb_hub_store_req_t;

  // the word as it stood before the access, STORE_RSP_LAT cycles after the grant
  typedef struct packed {
    logic        valid;
    logic        perr;
    logic [31:0] rdata;
  } cmb_hub_store_rsp_t;

  localparam int unsigned STORE_RSP_LAT = 2;

  // one engine bus transfer; valid is held until done
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [ENG_IDX_W-1:0]  eng;
    logic [ENG_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
    logic [3:0]            strb;
    logic [2:0]            prot;
  } cmb_hub_ebus_req_t;

  typedef struct packed {
    logic        done;
    logic        err;
    logic [31:0] rdata;
  } cmb_hub_ebus_rsp_t;

  // memory BIST registers read by the collector
  localparam logic [ENG_ADDR_W-1:0] ENG_STATUS = 12'h00C;
  localparam logic [ENG_ADDR_W-1:0] ENG_REPAIR0 = 12'h180;
  localparam logic [ENG_ADDR_W-1:0] ENG_ORIGIN0 = 12'h480;
  localparam int unsigned ENG_STATUS_MEM_READY = 2;
  localparam int unsigned ENG_ORIGIN_FIELD_MSB = 2;
  localparam int unsigned ENG_ORIGIN_PENDING = 4;
  localparam int unsigned ENG_ORIGIN_UNREPAIRABLE = 5;

  // register file outputs: commands and settings
  typedef struct packed {
    logic                          collect;
    logic                          prog;
    logic                          reload;
    logic                          abort;
    logic [MAX_ENG-1:0]            collect_mask;
    logic [PERIOD_W-1:0]           collect_period;
    logic                          period_we;
    logic                          window_busy;
    logic                          collect_hold;
  } cmb_hub_regs_out_t;

  // register file inputs: state and one-cycle events of the units
  typedef struct packed {
    logic                                 ready;
    logic                                 loading;
    logic                                 fuse_busy;
    cmb_hub_cmd_e                         fuse_cmd;
    logic                                 collect_busy;
    logic                                 collect_armed;
    logic                                 collect_periodic;
    logic [FUSE_NEXT_W-1:0]               fuse_next;
    logic [LOAD_ERR_W-1:0]                load_err_cnt;
    logic [MAX_ENG-1:0][MACROS-1:0]       dirty;
    logic [MAX_ENG-1:0][MACROS-1:0]       held;
    logic [MAX_ENG-1:0][MACROS-1:0]       unrep;
    logic [MAX_PORT-1:0]                  link;
    logic                                 load_done;
    logic                                 load_err;
    logic                                 collect_done;
    logic                                 collect_err;
    logic                                 changed;
    logic                                 prog_done;
    logic                                 prog_fail;
    logic                                 fuse_full;
    logic                                 parity_err;
    logic                                 link_refused;
    logic                                 link_lost;
  } cmb_hub_regs_in_t;

endpackage
