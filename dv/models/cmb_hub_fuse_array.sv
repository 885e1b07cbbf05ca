module cmb_hub_fuse_array #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned AW = $clog2(WORDS)
) (
    input logic clk_i,
    // rst_ni of the hub, which may withdraw a request
    input logic rst_ni,

    input  logic          rd_req_i,
    input  logic [AW-1:0] rd_addr_i,
    output logic          rd_ack_o,
    output logic [  31:0] rd_data_o,
    output logic          rd_err_o,

    input  logic          pg_req_i,
    input  logic [AW-1:0] pg_addr_i,
    input  logic [  31:0] pg_data_i,
    output logic          pg_ack_o,
    output logic          pg_err_o
);

  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned FOREVER = 32'hFFFF;

  logic [31:0] image[WORDS];
  logic [31:0] never_blow[WORDS];
  logic [31:0] extra_blow[WORDS];
  int unsigned read_errors[WORDS];
  int unsigned program_errors[WORDS];

  int unsigned rd_min = 4;
  int unsigned rd_max = 4;
  int unsigned pg_min = 4;
  int unsigned pg_max = 4;
  int unsigned random_state = 32'h2545_f491;

  // program steps taken; with cut_after non-zero the image freezes after that many
  int unsigned program_steps;
  int unsigned cut_after;
  bit frozen;

  int unsigned num_reads;
  int unsigned num_programs;
  int unsigned errors_seen;
  int worst_rd_latency;
  bit x_reported;

  int unsigned rd_wait;
  int unsigned rd_count;
  logic [AW-1:0] rd_held;
  bit rd_busy;
  int unsigned pg_wait;
  int unsigned pg_count;
  logic [AW-1:0] pg_held;
  logic [31:0] pg_data_held;
  bit pg_busy;

  // program log: address and data of each acknowledged step
  logic [AW-1:0] log_addr[$];
  logic [31:0] log_data[$];

  function automatic void report(string what);
    errors_seen++;
    if (errors_seen <= MAX_REPORTS) $display("ERROR %0t ps, fuse array: %s", $time, what);
  endfunction

  // xorshift32, so that the latency sequence is the same in every simulator
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    return low + next_random() % (high - low + 1);
  endfunction

  function automatic void clear();
    for (int w = 0; w < WORDS; w++) begin
      image[w] = '0;
      never_blow[w] = '0;
      extra_blow[w] = '0;
      read_errors[w] = 0;
      program_errors[w] = 0;
    end
    program_steps = 0;
    cut_after = 0;
    frozen = 1'b0;
    log_addr.delete();
    log_data.delete();
  endfunction

  function automatic void set_latency(int unsigned rlow, int unsigned rhigh, int unsigned plow,
                                      int unsigned phigh);
    if (rlow < 1 || rhigh < rlow || plow < 1 || phigh < plow) begin
      report($sformatf("latency ranges %0d..%0d and %0d..%0d not valid", rlow, rhigh, plow, phigh));
      return;
    end
    rd_min = rlow;
    rd_max = rhigh;
    pg_min = plow;
    pg_max = phigh;
  endfunction

  function automatic void set_cut(int unsigned steps);
    cut_after = steps;
    program_steps = 0;
    frozen = 1'b0;
  endfunction

  function automatic void unfreeze();
    frozen = 1'b0;
    cut_after = 0;
  endfunction

  function automatic int unsigned steps();
    return log_addr.size();
  endfunction

  function automatic logic [31:0] step_data(int unsigned index);
    return index < log_data.size() ? log_data[index] : 'x;
  endfunction

  function automatic logic [AW-1:0] step_addr(int unsigned index);
    return index < log_addr.size() ? log_addr[index] : 'x;
  endfunction

  function automatic void clear_log();
    log_addr.delete();
    log_data.delete();
  endfunction

  function automatic int unsigned errors();
    return errors_seen;
  endfunction

  initial begin
    clear();
    num_reads = 0;
    num_programs = 0;
    errors_seen = 0;
    worst_rd_latency = 0;
    x_reported = 1'b0;
    rd_count = 0;
    pg_count = 0;
    rd_busy = 1'b0;
    pg_busy = 1'b0;
    rd_wait = rd_min;
    pg_wait = pg_min;
  end

  // An acknowledge comes in cycle rd_wait of the request, the first cycle counted
  // as one, so a latency of 1 answers in the request's own cycle.
  assign rd_ack_o = rd_req_i === 1'b1 && rd_count + 1 == rd_wait;
  assign rd_data_o = rd_ack_o ? (rd_err_o ? 32'hDEAD_BEEF : image[rd_addr_i]) : '0;
  assign rd_err_o = rd_ack_o && read_errors[rd_addr_i] != 0;
  assign pg_ack_o = pg_req_i === 1'b1 && pg_count + 1 == pg_wait;
  assign pg_err_o = pg_ack_o && program_errors[pg_addr_i] != 0;

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      if (!x_reported && $isunknown({rd_req_i, pg_req_i})) begin
        x_reported = 1'b1;
        report("request unknown");
      end
      if (rd_req_i === 1'b1 && pg_req_i === 1'b1) report("read and program requested together");
      if (rd_req_i === 1'b1 && $isunknown(rd_addr_i)) report("read address unknown");
      if (pg_req_i === 1'b1 && $isunknown({pg_addr_i, pg_data_i})) begin
        report("program address or data unknown");
      end
    end

    // read port
    if (rd_req_i === 1'b1) begin
      if (!rd_busy) begin
        rd_held = rd_addr_i;
        rd_busy = 1'b1;
      end else if (rd_addr_i !== rd_held) begin
        report($sformatf("read address changed from %0d to %0d while requested", rd_held,
                         rd_addr_i));
      end
      if (rd_ack_o) begin
        num_reads++;
        if (rd_count + 1 > worst_rd_latency) worst_rd_latency = rd_count + 1;
        if (read_errors[rd_addr_i] != 0 && read_errors[rd_addr_i] != FOREVER) begin
          read_errors[rd_addr_i] <= read_errors[rd_addr_i] - 1;
        end
        rd_busy = 1'b0;
        rd_count <= 0;
        rd_wait <= draw(rd_min, rd_max);
      end else begin
        rd_count <= rd_count + 1;
      end
    end else begin
      if (rd_busy && rst_ni === 1'b1) report($sformatf("read of %0d withdrawn", rd_held));
      rd_busy = 1'b0;
      rd_count <= 0;
    end

    // program port
    if (pg_req_i === 1'b1) begin
      if (!pg_busy) begin
        pg_held = pg_addr_i;
        pg_data_held = pg_data_i;
        pg_busy = 1'b1;
      end else if (pg_addr_i !== pg_held || pg_data_i !== pg_data_held) begin
        report($sformatf("program of %0d changed while requested", pg_held));
      end
      if (pg_ack_o) begin
        num_programs++;
        log_addr.push_back(pg_addr_i);
        log_data.push_back(pg_data_i);
        if (!frozen) begin
          image[pg_addr_i] <= image[pg_addr_i] | (pg_data_i & ~never_blow[pg_addr_i]) |
              extra_blow[pg_addr_i];
        end
        program_steps++;
        if (cut_after != 0 && program_steps >= cut_after) frozen = 1'b1;
        if (program_errors[pg_addr_i] != 0 && program_errors[pg_addr_i] != FOREVER) begin
          program_errors[pg_addr_i] <= program_errors[pg_addr_i] - 1;
        end
        pg_busy = 1'b0;
        pg_count <= 0;
        pg_wait <= draw(pg_min, pg_max);
      end else begin
        pg_count <= pg_count + 1;
      end
    end else begin
      if (pg_busy && rst_ni === 1'b1) report($sformatf("program of %0d withdrawn", pg_held));
      pg_busy = 1'b0;
      pg_count <= 0;
    end
  end

endmodule
