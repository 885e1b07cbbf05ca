module cmb_jobsched_model #(
    parameter int unsigned NM = 24,
    parameter int unsigned NH = 16,
    parameter int unsigned NSTREAM = 8,
    parameter int unsigned MAX_LOG = 64
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               mem_ready_i,
    input  logic               req_i,
    input  logic [NSTREAM-1:0] streams_i,
    input  logic               tables_i,
    output logic               ack_o,
    output logic [NSTREAM-1:0] live_o,
    output logic [     NM-1:0] hold_o,
    input  logic [     NM-1:0] mem_active_i,
    input  logic [     NM-1:0] eng_active_i
);

  localparam int unsigned MAX_REPORTS = 10;

  typedef enum int {
    JOB_RUN,
    JOB_STOPPING,
    JOB_ACK,
    JOB_RELEASE
  } job_state_e;

  job_state_e state;
  int unsigned delay;
  int unsigned drop_delay;
  int unsigned count;
  bit withhold;
  bit pre_ack;
  int unsigned pre_left;
  logic [NSTREAM-1:0] live_next;
  logic [NSTREAM-1:0] window_streams;
  bit window_tables;
  bit granted;

  // protocol bookkeeping
  logic req_q;
  logic ack_q;
  logic [NSTREAM-1:0] streams_q;
  logic tables_q;
  int unsigned ack_low_run;
  int unsigned timeout_expect;
  bit first_after_reset;
  bit expect_unused;
  bit window_tested;
  logic [NSTREAM-1:0] check_streams;
  bit check_tables;

  bit trace;
  int unsigned num_errors;
  int unsigned num_grants;
  int unsigned num_requests;
  int unsigned num_unused;
  logic [NSTREAM:0] request_log[MAX_LOG];

  initial begin
    state = JOB_RUN;
    delay = 4;
    drop_delay = 0;
    count = 0;
    granted = 1'b0;
    window_streams = '0;
    window_tables = 1'b0;
    withhold = 1'b0;
    pre_ack = 1'b0;
    pre_left = 0;
    live_next = '0;
    live_o = '0;
    ack_o = 1'b0;
    hold_o = '0;
    req_q = 1'b0;
    ack_q = 1'b0;
    streams_q = '0;
    tables_q = 1'b0;
    ack_low_run = 0;
    timeout_expect = 1024;
    first_after_reset = 1'b1;
    expect_unused = 1'b0;
    window_tested = 1'b0;
    check_streams = '0;
    check_tables = 1'b0;
    num_errors = 0;
    num_grants = 0;
    num_requests = 0;
    num_unused = 0;
    trace = $test$plusargs("qsc_trace") != 0;
  end

  // controls
  function automatic void set_delay(int unsigned cycles);
    delay = cycles;
  endfunction

  function automatic void set_drop_delay(int unsigned cycles);
    drop_delay = cycles;
  endfunction

  function automatic void set_withhold(bit on);
    withhold = on;
  endfunction

  function automatic void set_live(logic [NSTREAM-1:0] streams);
    live_next = streams;
  endfunction

  function automatic void early_ack(int unsigned cycles);
    pre_ack  = 1'b1;
    pre_left = cycles;
  endfunction

  function automatic void set_timeout(int unsigned cycles);
    timeout_expect = cycles;
  endfunction

  function automatic void set_check(logic [NSTREAM-1:0] streams, bit tables);
    check_streams = streams;
    check_tables  = tables;
  endfunction

  function automatic void next_unused();
    expect_unused = 1'b1;
  endfunction

  function automatic void clear_log();
    num_requests = 0;
    num_grants = 0;
    num_unused = 0;
  endfunction

  function automatic int unsigned errors();
    return num_errors;
  endfunction

  function automatic int unsigned grants();
    return num_grants;
  endfunction

  function automatic int unsigned requests();
    return num_requests;
  endfunction

  function automatic logic [NSTREAM:0] request_at(int unsigned n);
    return n < MAX_LOG ? request_log[n] : '0;
  endfunction

  function automatic void report(string what);
    num_errors++;
    if (num_errors <= MAX_REPORTS) $display("%m: %0t ps: %s", $time, what);
  endfunction

  function automatic logic [NM-1:0] window_macros(logic [NSTREAM-1:0] streams, bit tables);
    logic [NM-1:0] macros;
    macros = '0;
    for (int m = 0; m < int'(NH); m++) macros[m] = streams[m/2];
    for (int m = NH; m < int'(NM); m++) macros[m] = tables;
    return macros;
  endfunction

  // Protocol checks. A test access is a macro access in a cycle without an engine
  // access to that macro, so the transparent tester on an unchecked stream is
  // allowed and only the streams named by set_check are watched.
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      req_q <= 1'b0;
      first_after_reset = 1'b1;
    end else begin
      if (req_i === 1'b1 && req_q !== 1'b1) begin
        if (ack_q === 1'b1) report("request raised while the acknowledge is high");
        if (first_after_reset && ack_low_run < timeout_expect) begin
          report($sformatf("first request after reset with the acknowledge low for %0d cycles",
                           ack_low_run));
        end
        if (trace) $display("%0t ps: quiesce request %0d, streams %b tables %b", $time,
                            num_requests, streams_i, tables_i);
        if (num_requests < MAX_LOG) request_log[num_requests] = {tables_i, streams_i};
        num_requests++;
        first_after_reset = 1'b0;
        streams_q <= streams_i;
        tables_q <= tables_i;
      end
      if (req_q === 1'b1 && req_i === 1'b1 && (streams_i !== streams_q || tables_i !== tables_q)) begin
        report("request fields changed while requested");
      end
      if (req_q === 1'b1 && req_i !== 1'b1 && ack_q !== 1'b1) begin
        report("request withdrawn before its acknowledge");
      end
      if ($isunknown(req_i)) report("qsc_req_o unknown");
      if (mem_ready_i === 1'b1) begin
        for (int m = 0; m < int'(NM); m++) begin
          if (mem_active_i[m] === 1'b1 && eng_active_i[m] !== 1'b1) begin
            if (m < int'(NH) ? check_streams[m/2] : check_tables) begin
              if (!granted || !window_macros(window_streams, window_tables)[m]) begin
                report($sformatf("macro %0d tested outside its window", m));
              end
            end
            if (granted && window_macros(window_streams, window_tables)[m]) window_tested = 1'b1;
          end
        end
      end
      req_q <= req_i;
    end
    ack_q <= ack_o;
    ack_low_run <= ack_o ? 0 : ack_low_run + 1;
  end

  // Acknowledge at a job boundary: the traffic of the window's macros stops two
  // cycles before the acknowledge rises and resumes once it has fallen.
  always @(posedge clk_i) begin
    if (pre_ack) begin
      ack_o <= 1'b1;
      if (pre_left == 0) begin
        pre_ack <= 1'b0;
        ack_o   <= 1'b0;
      end else begin
        pre_left <= pre_left - 1;
      end
    end else begin
      case (state)
        JOB_RUN: begin
          ack_o <= 1'b0;
          live_o <= live_next;
          if (req_i === 1'b1 && !withhold && ack_o !== 1'b1) begin
            if (count >= delay) begin
              window_streams <= streams_i & ~live_next;
              window_tables <= tables_i;
              hold_o <= window_macros(streams_i & ~live_next, tables_i);
              count <= 0;
              state <= JOB_STOPPING;
            end else begin
              count <= count + 1;
            end
          end else begin
            count <= 0;
          end
        end
        JOB_STOPPING: begin
          count <= count + 1;
          if (count >= 1) begin
            ack_o <= 1'b1;
            granted <= 1'b1;
            window_tested <= 1'b0;
            num_grants++;
            state <= JOB_ACK;
          end
        end
        JOB_ACK: begin
          if (req_i !== 1'b1 && count >= drop_delay) begin
            if (trace) $display("%0t ps: quiesce request dropped", $time);
            ack_o <= 1'b0;
            count <= 0;
            state <= JOB_RELEASE;
          end else if (req_i !== 1'b1) begin
            count <= count + 1;
          end else begin
            count <= 0;
          end
        end
        JOB_RELEASE: begin
          granted <= 1'b0;
          hold_o <= '0;
          count <= 0;
          if (expect_unused) begin
            num_unused++;
            expect_unused = 1'b0;
            if (window_tested) report("a grant released unused saw a test access");
          end
          state <= JOB_RUN;
        end
        default: state <= JOB_RUN;
      endcase
    end
  end

endmodule
