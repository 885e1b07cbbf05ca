module cmb_hub_eng_model #(
    parameter int unsigned ENGINE = 0,
    parameter int unsigned NM = 24
) (
    input logic clk_i,
    input logic rst_ni,

    // apb slave
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [11:0] paddr_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic [31:0] prdata_o,
    output logic        pready_o,
    output logic        pslverr_o,

    // fuse port requester
    output logic        fuse_req_o,
    output logic [ 4:0] fuse_addr_o,
    input  logic        fuse_ack_i,
    input  logic [31:0] fuse_data_i,
    input  logic        fuse_err_i,

    // repair_ready_o of the hub, for the answer latency
    input logic ready_i
);

  localparam logic [31:0] ID_VALUE = 32'h434D_4201;
  localparam logic [11:0] STATUS = 12'h00C;
  localparam logic [11:0] REPAIR0 = 12'h180;
  localparam logic [11:0] ORIGIN0 = 12'h480;
  localparam int unsigned MAX_REPORTS = 10;

  // settings of the testbench
  int unsigned wait_states = 1;
  bit auto_ready = 1'b1;
  bit mem_ready_set;
  logic [31:0] status_extra;
  logic [31:0] repair[NM];
  logic [31:0] origin[NM];
  bit error_word[1024];
  bit load_on = 1'b1;
  int unsigned load_gap = 1;

  // what the fuse port got
  logic [31:0] got_data[NM];
  bit got_err[NM];
  bit got[NM];
  int got_latency[NM];
  int unsigned loads_done;
  int unsigned answers;
  int worst_latency;

  // bus bookkeeping
  int unsigned num_reads;
  int unsigned num_writes;
  int unsigned num_errors;
  int last_length;
  logic [11:0] last_addr;
  int unsigned reads_of[1024];
  int unsigned errors_seen;

  function automatic void report(string what);
    errors_seen++;
    if (errors_seen <= MAX_REPORTS) $display("ERROR %0t ps, engine %0d: %s", $time, ENGINE, what);
  endfunction

  function automatic void clear_log();
    num_reads = 0;
    num_writes = 0;
    num_errors = 0;
    for (int w = 0; w < 1024; w++) reads_of[w] = 0;
    last_length = -1;
  endfunction

  function automatic void clear_answers();
    for (int m = 0; m < NM; m++) begin
      got[m] = 1'b0;
      got_err[m] = 1'b0;
      got_data[m] = '0;
      got_latency[m] = -1;
    end
    answers = 0;
    worst_latency = -1;
  endfunction

  function automatic void set_error_addr(int addr, bit on);
    error_word[(addr >> 2) & 1023] = on;
  endfunction

  function automatic int unsigned reads_at(int addr);
    return reads_of[(addr >> 2) & 1023];
  endfunction

  initial begin
    status_extra = '0;
    mem_ready_set = 1'b0;
    for (int m = 0; m < NM; m++) begin
      repair[m] = '0;
      origin[m] = '0;
    end
    clear_answers();
    clear_log();
    loads_done = 0;
  end

  // register map
  function automatic logic [31:0] read_value(logic [11:0] addr);
    int index;
    logic [11:0] word;
    word = {addr[11:2], 2'b00};
    if (word == 12'h000) return ID_VALUE;
    if (word == STATUS) return status_extra | {29'b0, mem_ready(), 2'b00};
    if (word >= REPAIR0 && word < REPAIR0 + 12'(4 * NM)) begin
      index = int'(word - REPAIR0) / 4;
      return repair[index];
    end
    if (word >= ORIGIN0 && word < ORIGIN0 + 12'(4 * NM)) begin
      index = int'(word - ORIGIN0) / 4;
      return origin[index];
    end
    return '0;
  endfunction

  // apb slave: pready_o rises after wait_states access cycles, never in reset
  int unsigned access_count;
  int unsigned transfer_cycles;
  bit in_setup_q;
  logic [11:0] held_addr;
  logic held_write;
  logic [31:0] held_wdata;

  assign pready_o = rst_ni === 1'b1 && psel_i === 1'b1 && penable_i === 1'b1 &&
      access_count == wait_states;
  assign pslverr_o = pready_o && error_word[paddr_i[11:2]];
  assign prdata_o = (pready_o && !pwrite_i) ? read_value(paddr_i) : '0;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_count <= 0;
      transfer_cycles <= 0;
      in_setup_q <= 1'b0;
    end else begin
      if ($isunknown(psel_i)) report("psel unknown");
      if (psel_i === 1'b1 && penable_i !== 1'b1) begin
        // setup cycle
        if (in_setup_q) report("two setup cycles in a row");
        in_setup_q <= 1'b1;
        transfer_cycles <= 1;
        access_count <= 0;
        held_addr <= paddr_i;
        held_write <= pwrite_i;
        held_wdata <= pwdata_i;
        if ($isunknown({pwrite_i, paddr_i})) report("address or direction unknown in setup");
      end else if (psel_i === 1'b1 && penable_i === 1'b1) begin
        if (!in_setup_q && access_count == 0) report("access phase without a setup phase");
        in_setup_q <= 1'b0;
        transfer_cycles <= transfer_cycles + 1;
        if (paddr_i !== held_addr || pwrite_i !== held_write ||
            (pwrite_i && pwdata_i !== held_wdata)) begin
          report($sformatf("transfer to %h changed during its access phase", held_addr));
        end
        if (pready_o) begin
          last_length <= int'(transfer_cycles) + 1;
          last_addr <= paddr_i;
          access_count <= 0;
          if (pslverr_o) num_errors <= num_errors + 1;
          if (pwrite_i) begin
            num_writes <= num_writes + 1;
          end else begin
            num_reads <= num_reads + 1;
            reads_of[paddr_i[11:2]] = reads_of[paddr_i[11:2]] + 1;
          end
        end else begin
          access_count <= access_count + 1;
        end
      end else begin
        // penable is shared by every engine, so it is checked with psel alone
        if (in_setup_q) report("setup phase not followed by an access phase");
        in_setup_q <= 1'b0;
        access_count <= 0;
      end
    end
  end

  // fuse port: one cycle after reset, then one macro at a time with load_gap idle
  // cycles between an acknowledge and the next request, as the memory BIST does
  typedef enum int {
    LOAD_IDLE,
    LOAD_REQ,
    LOAD_GAP,
    LOAD_DONE
  } load_state_e;
  load_state_e load_state;
  int unsigned load_index;
  int unsigned gap_count;
  longint now;
  longint seen_start;

  function automatic logic mem_ready();
    return auto_ready ? (load_state == LOAD_DONE) : mem_ready_set;
  endfunction

  // single requests of the testbench, of any macro index, raised a set number of
  // cycles after a trigger and held across an engine reset
  bit ask_armed;
  bit ask_on_read;
  logic [11:0] ask_addr;
  logic [4:0] ask_macro;
  int unsigned ask_wait;
  bit ask_counting;
  bit ask_req;
  bit ask_got;
  logic [31:0] ask_data;
  bit ask_err;
  longint ask_raised;
  int ask_latency;

  function automatic void ask(int macro, int delay, bit on_read, int addr);
    ask_macro = 5'(macro);
    ask_wait = delay;
    ask_on_read = on_read;
    ask_addr = {addr[11:2], 2'b00};
    ask_counting = 1'b0;
    ask_got = 1'b0;
    ask_data = '0;
    ask_err = 1'b0;
    ask_latency = -1;
    ask_armed = 1'b1;
  endfunction

  initial begin
    ask_armed = 1'b0;
    ask_req = 1'b0;
    ask_got = 1'b0;
  end

  always @(posedge clk_i) begin
    if (ask_req) begin
      if (fuse_ack_i === 1'b1) begin
        ask_req <= 1'b0;
        ask_got = 1'b1;
        ask_data = fuse_data_i;
        ask_err = fuse_err_i;
        ask_latency = int'(now - ask_raised) + 1;
      end
    end else if (ask_armed) begin
      if (!ask_counting && (!ask_on_read ||
          (pready_o && !pwrite_i && {paddr_i[11:2], 2'b00} == ask_addr))) begin
        ask_counting = 1'b1;
      end
      if (ask_counting) begin
        if (ask_wait == 0) begin
          if (load_state == LOAD_REQ) report("single request during the load");
          ask_req <= 1'b1;
          ask_raised <= now + 1;
          ask_armed = 1'b0;
        end else begin
          ask_wait--;
        end
      end
    end
  end

  assign fuse_req_o = (rst_ni === 1'b1 && load_state == LOAD_REQ) || ask_req;
  assign fuse_addr_o = ask_req ? ask_macro : 5'(load_index);

  always @(posedge clk_i) now <= now + 1;

  initial begin
    now = 0;
    load_state = LOAD_IDLE;
    load_index = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_state <= LOAD_IDLE;
      load_index <= 0;
      gap_count <= 0;
      seen_start <= -1;
    end else begin
      if (fuse_ack_i === 1'b1 && load_state != LOAD_REQ && !ask_req) begin
        report("fuse acknowledge without a request");
      end
      if ($isunknown(fuse_ack_i)) report("fuse acknowledge unknown");
      case (load_state)
        LOAD_IDLE: begin
          if (load_on) begin
            load_state <= LOAD_REQ;
            load_index <= 0;
            seen_start <= -1;
          end
        end
        LOAD_REQ: begin
          if (seen_start < 0 && ready_i === 1'b1) seen_start <= now;
          if (fuse_ack_i === 1'b1 && !ask_req) begin
            int latency;
            // cycles from the first one seen with the store ready to the acknowledge, both counted
            latency = int'(now - (seen_start < 0 ? now : seen_start)) + 1;
            if (ready_i !== 1'b1) report("fuse answer while repair_ready_o is low");
            if ($isunknown({fuse_err_i, fuse_data_i})) report("fuse answer unknown");
            if (fuse_err_i === 1'b1 && fuse_data_i !== '0) begin
              report($sformatf("fuse answer of macro %0d with an error and data %h", load_index,
                               fuse_data_i));
            end
            got[load_index] = 1'b1;
            got_data[load_index] = fuse_data_i;
            got_err[load_index] = fuse_err_i;
            got_latency[load_index] = latency;
            repair[load_index] = fuse_err_i ? '0 : fuse_data_i;
            origin[load_index] = '0;
            answers++;
            if (latency > worst_latency) worst_latency = latency;
            if (load_index == NM - 1) begin
              load_state <= LOAD_DONE;
              loads_done++;
            end else begin
              load_index <= load_index + 1;
              if (load_gap == 0) begin
                    seen_start <= -1;
              end else begin
                load_state <= LOAD_GAP;
                gap_count <= 1;
              end
            end
          end
        end
        LOAD_GAP: begin
          if (gap_count >= load_gap) begin
            load_state <= LOAD_REQ;
            seen_start <= -1;
          end else begin
            gap_count <= gap_count + 1;
          end
        end
        default: ;
      endcase
    end
  end

  function automatic bit loaded();
    return load_state == LOAD_DONE;
  endfunction

  function automatic int unsigned errors();
    return errors_seen;
  endfunction

endmodule
