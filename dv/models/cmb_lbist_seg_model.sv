module cmb_lbist_seg_model #(
    parameter int unsigned NC = 4,
    parameter int unsigned L = 8,
    parameter int unsigned SEG = 0,
    parameter bit XCHAIN = 1'b0
) (
    input  logic          clk_i,
    input  logic          test_i,
    input  logic          clk_en_i,
    input  logic          se_i,
    input  logic          xb_i,
    input  logic          iso_i,
    input  logic          rst_ni,
    input  logic          eng_rst_ni = 1'b1,
    input  logic [NC-1:0] scan_in_i,
    output logic [NC-1:0] scan_out_o,
    output logic [   3:0] func_out_o
);

  localparam bit HAS_X = XCHAIN && NC >= 2;
  localparam int unsigned X_INDEX = HAS_X ? NC - 1 : NC;
  localparam int unsigned NF = HAS_X ? NC - 1 : NC;
  localparam int unsigned WORDS = (L + 31) / 32;
  localparam int unsigned MAX_REPORTS = 10;

  typedef logic [L-1:0] chain_t;

  // the chain loops run to a variable, so that Verilator keeps them as loops instead of
  // unrolling wide vector code for every chain, which takes minutes to compile
  int num_chains = NC;

  function automatic int unsigned chain_length(int unsigned chain);
    return L - (chain % 4) * L / 8;
  endfunction

  function automatic chain_t length_mask(int unsigned chain);
    return chain_t'({L{1'b1}}) >> (L - chain_length(chain));
  endfunction

  function automatic chain_t random_chain();
    logic [WORDS*32-1:0] wide;
    for (int w = 0; w < WORDS; w++) wide[w*32+:32] = $urandom;
    return chain_t'(wide);
  endfunction

  chain_t cells[NC];
  bit stale;
  logic [63:0] noise;

  // faults, one mask per kind and chain
  chain_t cap_sa0[NC] = '{default: '0};
  chain_t cap_sa1[NC] = '{default: '0};
  chain_t cap_rise[NC] = '{default: '0};
  chain_t cap_fall[NC] = '{default: '0};
  chain_t scan_sa0[NC] = '{default: '0};
  chain_t scan_sa1[NC] = '{default: '0};

  // capture inputs of the last pulse, for the transition faults
  chain_t last_input[NC];
  bit last_capture;

  // counters and checks
  int unsigned strobes = 0;
  int unsigned captures = 0;
  int unsigned tests = 0;
  bit clamp_error = 1'b0;
  bit reset_error = 1'b0;
  bit gate_error = 1'b0;
  int unsigned error_count = 0;

  bit four_state;

  initial begin
    logic probe;
    probe = 1'bx;
    four_state = $isunknown(probe);
  end

  function automatic void clear_faults();
    for (int c = 0; c < num_chains; c++) begin
      cap_sa0[c]  = '0;
      cap_sa1[c]  = '0;
      cap_rise[c] = '0;
      cap_fall[c] = '0;
      scan_sa0[c] = '0;
      scan_sa1[c] = '0;
    end
  endfunction

  // kind: 0 cap_sa0, 1 cap_sa1, 2 cap_str, 3 cap_stf, 4 scan_sa0, 5 scan_sa1
  function automatic void set_fault(int kind, int chain, int position);
    if (chain < 0 || chain >= NC || position < 0 || position >= int'(chain_length(chain))) begin
      $error("%m: fault on chain %0d cell %0d is outside segment %0d", chain, position, SEG);
      return;
    end
    case (kind)
      0: cap_sa0[chain][position] = 1'b1;
      1: cap_sa1[chain][position] = 1'b1;
      2: cap_rise[chain][position] = 1'b1;
      3: cap_fall[chain][position] = 1'b1;
      4: scan_sa0[chain][position] = 1'b1;
      5: scan_sa1[chain][position] = 1'b1;
      default: $error("%m: fault kind %0d is not known", kind);
    endcase
  endfunction

  function automatic void clear_flags();
    clamp_error = 1'b0;
    reset_error = 1'b0;
    gate_error  = 1'b0;
  endfunction

  function automatic int unsigned errors();
    return error_count;
  endfunction

  // clock gate, latch open while the clock is low
  logic gate_enable;

  always_latch begin
    if (!clk_i) gate_enable = test_i ? clk_en_i : 1'b1;
  end

  // cells
  always_ff @(posedge clk_i or negedge rst_ni or negedge eng_rst_ni) begin
    chain_t base[NC];
    chain_t next[NC];
    chain_t inputs[NC];
    chain_t keep;
    chain_t up;
    chain_t down;
    logic edge_bit;

    if (!rst_ni || !eng_rst_ni) begin
      for (int c = 0; c < num_chains; c++) cells[c] <= '0;
      stale <= 1'b0;
      last_capture <= 1'b0;
    end else if (!test_i) begin
      // functional state is drawn when the segment leaves functional mode, to keep the
      // free-running clock cheap, and the outputs carry fresh noise meanwhile
      stale <= 1'b1;
      noise <= {$urandom, $urandom};
      last_capture <= 1'b0;
    end else if (stale || gate_enable !== 1'b0) begin
      for (int c = 0; c < num_chains; c++) begin
        base[c] = stale ? random_chain() & length_mask(c) : cells[c];
        next[c] = base[c];
      end

      if (gate_enable !== 1'b1) begin
        if (gate_enable !== 1'b0) for (int c = 0; c < num_chains; c++) next[c] = 'x;
        last_capture <= 1'b0;
      end else if (se_i) begin
        for (int c = 0; c < num_chains; c++) begin
          next[c] = (base[c] << 1 | chain_t'(scan_in_i[c])) & length_mask(c);
          next[c] = next[c] & ~scan_sa0[c] | scan_sa1[c];
        end
        last_capture <= 1'b0;
      end else begin
        for (int c = 0; c < num_chains; c++) begin
          if (HAS_X && c == X_INDEX) begin
            inputs[c] = four_state ? {L{1'bx}} : random_chain();
          end else begin
            up = base[(c+1)%NF];
            down = base[(c+NF-1)%NF];
            edge_bit = xb_i ? 1'(c % 2) : 1'($urandom);
            inputs[c] = (base[c] << 1 | chain_t'(edge_bit)) ^ (up & ~(down >> 1));
          end
          inputs[c] = (inputs[c] & length_mask(c)) & ~cap_sa0[c] | cap_sa1[c];
          next[c]   = inputs[c];
          if (last_capture) begin
            keep = cap_rise[c] & ~last_input[c] & inputs[c] | cap_fall[c] & last_input[c] & ~inputs[c];
            next[c] = inputs[c] & ~keep | base[c] & keep;
          end
          last_input[c] <= inputs[c];
        end
        last_capture <= 1'b1;
      end

      for (int c = 0; c < num_chains; c++) cells[c] <= next[c];
      stale <= 1'b0;
    end else begin
      last_capture <= 1'b0;
    end
  end

  for (genvar c = 0; c < NC; c++) begin : g_scan_out
    localparam int unsigned LAST = chain_length(c) - 1;
    assign scan_out_o[c] = stale ? noise[c] : cells[c][LAST];
  end

  for (genvar k = 0; k < 4; k++) begin : g_func_out
    localparam int unsigned CHAIN = k % NF;
    localparam int unsigned LAST = chain_length(CHAIN) - 1;
    assign func_out_o[k] = iso_i ? 1'(k % 2) : stale ? noise[k] : cells[CHAIN][LAST];
  end

  // sequence checks
  bit test_q = 1'b0;
  bit iso_q = 1'b0;
  bit dirty = 1'b0;
  bit test_reset = 1'b0;

  function automatic void report(string what);
    error_count++;
    if (error_count <= MAX_REPORTS) $error("%m: segment %0d %s", SEG, what);
  endfunction

  always @(posedge clk_i) begin
    bit pulse;
    bit in_test_reset;

    pulse = test_i === 1'b1 && gate_enable === 1'b1;
    in_test_reset = rst_ni === 1'b0 && (dirty || test_reset);

    if (test_i === 1'b1 && !test_q) begin
      tests++;
      strobes  = 0;
      captures = 0;
    end
    if (pulse && rst_ni === 1'b1 && eng_rst_ni !== 1'b0) begin
      if (se_i === 1'b1) strobes++;
      else captures++;
    end

    // a reset of the engine drops isolation with the segment reset, which the checks accept
    if (eng_rst_ni === 1'b0) begin
      dirty = 1'b0;
      test_reset = 1'b0;
    end else begin
      if (test_i === 1'b0 && (clk_en_i === 1'b1 || se_i === 1'b1)) begin
        gate_error = 1'b1;
        report("has its clock enable or scan enable high out of test mode");
      end
      if (test_i === 1'b1 && $isunknown(clk_en_i)) begin
        gate_error = 1'b1;
        report("has an unknown clock enable in test mode");
      end
      if (iso_i !== 1'b1 && (test_i === 1'b1 || in_test_reset)) begin
        clamp_error = 1'b1;
        report(
            test_i === 1'b1 ? "is in test mode with isolation low" :
                                 "is in its reset after a test with isolation low");
      end
      if (iso_q && iso_i === 1'b0 && dirty) begin
        reset_error = 1'b1;
        report("leaves isolation with test state in its cells");
      end

      if (rst_ni === 1'b0) dirty = 1'b0;
      else if (pulse) dirty = 1'b1;
      test_reset = in_test_reset;
    end
    test_q = test_i === 1'b1;
    iso_q  = iso_i === 1'b1;
  end

endmodule
