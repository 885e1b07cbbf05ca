module cmb_fuse_model #(
    parameter int unsigned NM = 24
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        req_i,
    input  logic [ 4:0] addr_i,
    output logic        ack_o,
    output logic [31:0] data_o,
    output logic        err_o
);

  logic [31:0] words[NM] = '{default: '0};
  bit word_error[NM];
  int unsigned min_latency = 1;
  int unsigned max_latency = 8;
  int unsigned random_state = 32'h2545_f491;
  int unsigned num_requests;

  bit pending;
  int unsigned remaining;
  logic [4:0] held_addr;

  // xorshift32, so that the latency sequence is the same in every simulator
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic void set_seed(int s);
    random_state = s * 32'h9e37_79b9 ^ 32'h2545_f491;
    if (random_state == 0) random_state = 32'h2545_f491;
  endfunction

  function automatic void set_latency(int min_lat, int max_lat);
    if (min_lat < 1 || max_lat < min_lat) begin
      $error("%m: latency range %0d..%0d is not valid", min_lat, max_lat);
      return;
    end
    min_latency = min_lat;
    max_latency = max_lat;
  endfunction

  function automatic void set_word(int macro, logic [31:0] w);
    if (macro < 0 || macro >= NM) $error("%m: macro %0d outside 0..%0d", macro, NM - 1);
    else words[macro] = w;
  endfunction

  function automatic void set_error(int macro, bit e);
    if (macro < 0 || macro >= NM) $error("%m: macro %0d outside 0..%0d", macro, NM - 1);
    else word_error[macro] = e;
  endfunction

  function automatic int unsigned requests();
    return num_requests;
  endfunction

  function automatic void answer();
    ack_o <= 1'b1;
    if (int'(held_addr) < NM) begin
      data_o <= words[held_addr];
      err_o  <= word_error[held_addr];
    end else begin
      data_o <= '0;
      err_o  <= 1'b1;
    end
  endfunction

  function automatic void take_request();
    num_requests++;
    held_addr = addr_i;
    if ($isunknown(addr_i) || int'(addr_i) >= NM) begin
      $error("%m: fuse address %0d outside 0..%0d", addr_i, NM - 1);
    end
    remaining = min_latency + next_random() % (max_latency - min_latency + 1) - 1;
    if (remaining == 0) answer();
    else pending <= 1'b1;
  endfunction

  function automatic void follow_request();
    if (req_i !== 1'b1) $error("%m: fuse request dropped before the acknowledge");
    if (addr_i !== held_addr) $error("%m: fuse address changed while requested");
    remaining--;
    if (remaining == 0) begin
      pending <= 1'b0;
      answer();
    end
  endfunction

  // sampled on the clock, because the requester clears req_i in the same
  // instant as the reset edge
  always @(posedge clk_i) begin
    if (!rst_ni && req_i === 1'b1) $error("%m: fuse request while in reset");
  end

  // A request is taken when req_i is high outside the acknowledge cycle. The
  // acknowledge comes latency cycles after the first cycle of the request.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_o   <= 1'b0;
      data_o  <= '0;
      err_o   <= 1'b0;
      pending <= 1'b0;
    end else begin
      ack_o  <= 1'b0;
      data_o <= '0;
      err_o  <= 1'b0;
      if (ack_o) begin
        if (req_i === 1'b1 && addr_i !== held_addr) begin
          $error("%m: fuse address changed in the acknowledge cycle");
        end
      end else if (pending) begin
        follow_request();
      end else if ($isunknown(req_i)) begin
        $error("%m: fuse request is unknown");
      end else if (req_i) begin
        take_request();
      end
    end
  end

endmodule
