module cmb_lbist_jobsched_model #(
    parameter int unsigned NSEG = 4
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            req_i,
    output logic            ack_o,
    output logic [NSEG-1:0] live_o,
    output logic            job_start_o
);

  localparam int unsigned MAX_REPORTS = 10;

  typedef enum int {
    SCHED_RUN,
    SCHED_WAIT,
    SCHED_ACK,
    SCHED_DROP
  } sched_state_e;

  sched_state_e state;
  bit never;
  int unsigned delay_low;
  int unsigned delay_high;
  int unsigned drop_delay;
  int unsigned count;
  int unsigned timeout_expect;

  // live flags taken at a cycle counted from the rise of the acknowledge
  logic [NSEG-1:0] live_next;
  logic [NSEG-1:0] live_pending;
  bit pending_on;
  int pending_offset;
  int pending_left;

  // protocol bookkeeping
  logic req_q;
  logic ack_q;
  int unsigned ack_low_run;
  bit first_after_reset;
  int unsigned num_errors;
  int unsigned num_requests;
  int unsigned num_grants;
  int unsigned num_jobs;

  initial begin
    state = SCHED_RUN;
    never = 1'b0;
    delay_low = 4;
    delay_high = 4;
    drop_delay = 0;
    count = 0;
    timeout_expect = 1024;
    live_next = '0;
    live_pending = '0;
    pending_on = 1'b0;
    pending_offset = 0;
    pending_left = 0;
    ack_o = 1'b0;
    live_o = '0;
    job_start_o = 1'b0;
    req_q = 1'b0;
    ack_q = 1'b0;
    ack_low_run = 0;
    first_after_reset = 1'b1;
    num_errors = 0;
    num_requests = 0;
    num_grants = 0;
    num_jobs = 0;
  end

  // controls
  function automatic void set_delay(int unsigned low, int unsigned high);
    never = 1'b0;
    delay_low = low < 1 ? 1 : low;
    delay_high = high < delay_low ? delay_low : high;
  endfunction

  function automatic void set_never();
    never = 1'b1;
  endfunction

  function automatic void set_drop_delay(int unsigned cycles);
    drop_delay = cycles;
  endfunction

  function automatic void set_live(logic [NSEG-1:0] live);
    live_next = live;
    live_o = live;
  endfunction

  // offset 0 changes the flags in the cycle the acknowledge rises, -1 one cycle
  // before (a delay of at least two), 1 one cycle after and so on
  function automatic void live_at_ack(logic [NSEG-1:0] live, int offset);
    live_pending = live;
    pending_on = 1'b1;
    pending_offset = offset;
  endfunction

  function automatic void set_timeout(int unsigned cycles);
    timeout_expect = cycles;
  endfunction

  function automatic int unsigned errors();
    return num_errors;
  endfunction

  function automatic int unsigned requests();
    return num_requests;
  endfunction

  function automatic int unsigned grants();
    return num_grants;
  endfunction

  function automatic int unsigned jobs();
    return num_jobs;
  endfunction

  function automatic void report(string what);
    num_errors++;
    if (num_errors <= MAX_REPORTS) $display("%m: %0t ps: %s", $time, what);
  endfunction

  // protocol checks of the requester
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      req_q <= 1'b0;
      first_after_reset = 1'b1;
    end else begin
      if ($isunknown(req_i)) report("qsc_req_o unknown");
      if (req_i === 1'b1 && req_q !== 1'b1) begin
        if (ack_q === 1'b1) report("request raised before the acknowledge was seen low");
        if (first_after_reset && ack_low_run < timeout_expect) begin
          report($sformatf("first request after reset with the acknowledge low for %0d cycles",
                           ack_low_run));
        end
        num_requests++;
        first_after_reset = 1'b0;
      end
      if (req_q === 1'b1 && req_i !== 1'b1 && ack_q !== 1'b1) begin
        report("request withdrawn before its acknowledge");
      end
      if (job_start_o && req_q === 1'b1) report("job started while the request is high");
      req_q <= req_i;
    end
    ack_q <= ack_o;
    ack_low_run <= ack_o ? 0 : ack_low_run + 1;
  end

  // Jobs start at random boundaries while no request is seen. The acknowledge
  // rises delay cycles after the request, so delay 1 gives it in the next cycle.
  always @(posedge clk_i) begin
    bit raise;
    bit early;
    job_start_o <= 1'b0;
    raise = 1'b0;
    early = 1'b0;
    if (rst_ni !== 1'b1) begin
      state <= SCHED_RUN;
      ack_o <= 1'b0;
      pending_left = 0;
    end else begin
      case (state)
        SCHED_RUN: begin
          if (req_i === 1'b1 && ack_o !== 1'b1) begin
            count = $urandom_range(delay_high, delay_low);
            if (!never && count <= 1) raise = 1'b1;
            else begin
              state <= SCHED_WAIT;
              early = !never && count == 2;
            end
          end else if ($urandom_range(7, 0) == 0) begin
            job_start_o <= 1'b1;
            num_jobs++;
          end
        end
        SCHED_WAIT: begin
          if (!never) begin
            if (count > 1) count--;
            if (count <= 1) raise = 1'b1;
            else early = count == 2;
          end
        end
        SCHED_ACK: begin
          if (req_i !== 1'b1) begin
            if (drop_delay == 0) begin
              ack_o <= 1'b0;
              state <= SCHED_RUN;
            end else begin
              count = drop_delay;
              state <= SCHED_DROP;
            end
          end
        end
        SCHED_DROP: begin
          count--;
          if (count == 0) begin
            ack_o <= 1'b0;
            state <= SCHED_RUN;
          end
        end
        default: state <= SCHED_RUN;
      endcase
    end

    // live flags timed to the acknowledge
    if (pending_left != 0) begin
      pending_left--;
      if (pending_left == 0) begin
        live_o <= live_pending;
        live_next = live_pending;
      end
    end
    if (pending_on && ((early && pending_offset < 0) || (raise && pending_offset <= 0))) begin
      live_o <= live_pending;
      live_next = live_pending;
      pending_on = 1'b0;
    end else if (pending_on && raise) begin
      pending_left = pending_offset;
      pending_on = 1'b0;
    end
    if (raise) begin
      ack_o <= 1'b1;
      num_grants++;
      state <= SCHED_ACK;
    end
  end

endmodule
