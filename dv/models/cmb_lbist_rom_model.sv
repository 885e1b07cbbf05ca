module cmb_lbist_rom_model #(
    parameter int unsigned AW = 10,
    parameter int unsigned MAX_PENDING = 64
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          req_valid_i,
    input  logic [AW-1:0] req_addr_i,
    output logic          rsp_valid_o,
    output logic          rsp_err_o,
    output logic [  31:0] rsp_data_o
);

  localparam int unsigned MAX_REPORTS = 10;

  logic [31:0] words[2**AW];
  bit word_err[2**AW];
  int unsigned latency_low;
  int unsigned latency_high;

  // requests waiting for their response, with the cycle of the response
  longint due_q[$];
  logic [AW-1:0] addr_q[$];
  longint last_due;
  longint now;

  int unsigned num_requests;
  int unsigned num_responses;
  int unsigned num_errors;
  logic [AW-1:0] prev_addr;
  bit prev_valid;

  initial begin
    for (int a = 0; a < 2 ** AW; a++) begin
      words[a] = '0;
      word_err[a] = 1'b0;
    end
    latency_low = 1;
    latency_high = 1;
    last_due = 0;
    now = 0;
    num_requests = 0;
    num_responses = 0;
    num_errors = 0;
    prev_valid = 1'b0;
    prev_addr = '0;
    rsp_valid_o = 1'b0;
    rsp_err_o = 1'b0;
    rsp_data_o = '0;
  end

  function automatic void clear();
    for (int a = 0; a < 2 ** AW; a++) begin
      words[a] = '0;
      word_err[a] = 1'b0;
    end
  endfunction

  function automatic void set_word(int unsigned addr, logic [31:0] data);
    words[addr] = data;
  endfunction

  function automatic void set_error(int unsigned addr, bit on);
    word_err[addr] = on;
  endfunction

  function automatic void set_latency(int unsigned low, int unsigned high);
    if (low < 1 || high < low) begin
      report($sformatf("latency %0d to %0d is not valid", low, high));
    end else begin
      latency_low  = low;
      latency_high = high;
    end
  endfunction

  function automatic void report(string what);
    num_errors++;
    if (num_errors <= MAX_REPORTS) $display("%m: %0t ps: %s", $time, what);
  endfunction

  function automatic int unsigned errors();
    return num_errors;
  endfunction

  function automatic int unsigned requests();
    return num_requests;
  endfunction

  function automatic int unsigned pending();
    return due_q.size();
  endfunction

  // The six words of an entry come as six requests in consecutive cycles, and
  // words 6 and 7 are never read.
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      prev_valid <= 1'b0;
    end else begin
      if ($isunknown(req_valid_i)) report("request valid unknown");
      if (req_valid_i === 1'b1) begin
        if ($isunknown(req_addr_i)) report("request address unknown");
        if (req_addr_i[2:0] > 3'd5) report($sformatf("word %0d of an entry read", req_addr_i[2:0]));
        if (req_addr_i[2:0] != 3'd0 &&
            (!prev_valid || prev_addr != req_addr_i - 1'b1)) begin
          report($sformatf("request of %h does not follow the one of the word before",
                           req_addr_i));
        end
        if (req_addr_i[2:0] == 3'd0 && prev_valid && prev_addr[2:0] != 3'd5) begin
          report($sformatf("request of %h cuts short the entry at %h", req_addr_i, prev_addr));
        end
      end else if (prev_valid && prev_addr[2:0] != 3'd5) begin
        report($sformatf("entry fetch stops after %h", prev_addr));
      end
      prev_valid <= req_valid_i === 1'b1;
      prev_addr  <= req_addr_i;
    end
  end

  // in-order responses, one cycle each
  always @(posedge clk_i) begin
    longint due;
    if (rst_ni !== 1'b1) begin
      due_q.delete();
      addr_q.delete();
      rsp_valid_o <= 1'b0;
      rsp_err_o   <= 1'b0;
      rsp_data_o  <= '0;
      last_due = now;
    end else begin
      if (req_valid_i === 1'b1) begin
        due = now + longint'($urandom_range(latency_high, latency_low));
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        due_q.push_back(due);
        addr_q.push_back(req_addr_i);
        num_requests++;
        if (due_q.size() > MAX_PENDING) report("responses pile up");
      end
      if (due_q.size() != 0 && due_q[0] == now + 1) begin
        rsp_valid_o <= 1'b1;
        rsp_err_o   <= word_err[addr_q[0]];
        rsp_data_o  <= words[addr_q[0]];
        void'(due_q.pop_front());
        void'(addr_q.pop_front());
        num_responses++;
      end else begin
        if (due_q.size() != 0 && due_q[0] <= now) report("a response was not given in its cycle");
        rsp_valid_o <= 1'b0;
        rsp_err_o   <= 1'b0;
        rsp_data_o  <= '0;
      end
    end
    now++;
  end

endmodule
