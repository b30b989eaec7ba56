// tb_target_pkg: table-driven Mealy machine standing in for the target on the x/y streams, with
// random x_ready stalls, a selectable response latency and fault injection (mute, illegal).
package tb_target_pkg;
  import tb_common_pkg::*;

  typedef struct {
    longint unsigned due;  // first cycle the response may be valid
    int value;
  } response_t;

  class tb_target;
    // Transition table: next_state / output indexed by state * inputs + x; an output of -1
    // takes the symbol and never answers.
    bit have_table;
    int num_states;
    int num_inputs;
    int num_outputs;
    int next_state[];
    int output_of[];
    int state;

    // Peer behaviour.
    int latency_min;
    int latency_max;
    int xstall_percent;
    int mute_left;
    int illegal_left;
    int illegal_value;
    // x_delay > 0: the next symbol is taken exactly in its x_delay-th cycle of x_valid.
    int x_delay;
    int x_valid_cycles;

    // Responses not yet taken, oldest first; one per symbol taken (unless muted).
    response_t responses[$];

    // Values driven in the next cycle.
    bit x_ready_next;
    bit y_valid_next;
    logic [Y_W_MAX-1:0] y_data_next;

    int unsigned symbols_taken;
    int unsigned responses_sent;

    function new();
      have_table = 0;
      state = 0;
      latency_min = 1;
      latency_max = 1;
      xstall_percent = 0;
      mute_left = 0;
      illegal_left = 0;
      illegal_value = 0;
      x_delay = 0;
      x_valid_cycles = 0;
      x_ready_next = 1;
      y_valid_next = 0;
      y_data_next = '0;
      symbols_taken = 0;
      responses_sent = 0;
    endfunction

    function void set_table(int states, int inputs, int outputs, int next_tab[], int out_tab[]);
      if (outputs > cfg.num_resp)
        $fatal(1, "target: %0d outputs do not fit the %0d-bit y stream", outputs, cfg.y_w);
      num_states  = states;
      num_inputs  = inputs;
      num_outputs = outputs;
      next_state  = next_tab;
      output_of   = out_tab;
      have_table  = 1;
    endfunction

    function void set_state(int new_state);
      if (!have_table || new_state < 0 || new_state >= num_states)
        $fatal(1, "target: init %0d with no table or outside the table", new_state);
      state = new_state;
    endfunction

    function void set_latency(int min_cycles, int max_cycles);
      if (min_cycles < 1 || max_cycles < min_cycles)
        $fatal(
            1,
            "target: latency %0d %0d unsupported (1 = the cycle after x is taken)",
            min_cycles,
            max_cycles
        );
      latency_min = min_cycles;
      latency_max = max_cycles;
    endfunction

    // Always-ready peer in the sense of the latency target.
    function bit always_ready();
      return latency_min == 1 && latency_max == 1 && xstall_percent == 0;
    endfunction

    // A response with no symbol behind it, valid from the next cycle (after any pending ones).
    function void add_spurious(int value, longint unsigned cycle);
      response_t response;
      response.due   = cycle + 1;
      response.value = value;
      responses.push_back(response);
    endfunction

    function bit idle();
      return responses.size() == 0;
    endfunction

    // One cycle: `pins` is what the pins carried in cycle `cycle`; computes the drive of the
    // next cycle. x is not taken while the design is in reset (its outputs are not valid then).
    function void tick(pins_t pins, longint unsigned cycle);
      int x;
      int y;
      response_t response;
      if (pins.y_valid && pins.y_ready) begin
        void'(responses.pop_front());
        responses_sent++;
      end
      if (pins.rst_n && pins.x_valid && pins.x_ready) begin
        symbols_taken++;
        x = int'(pins.x_data);
        if (have_table) begin
          if (state >= num_states || x >= num_inputs)
            $fatal(
                1,
                "[cycle %0d] target: state %0d input %0d outside the %0dx%0d table",
                cycle,
                state,
                x,
                num_states,
                num_inputs
            );
          y = output_of[state*num_inputs+x];
          state = next_state[state*num_inputs+x];
          if (mute_left > 0) begin
            mute_left--;
          end else if (y >= 0) begin
            if (illegal_left > 0) begin
              y = illegal_value;
              illegal_left--;
            end
            response.due   = cycle + longint'($urandom_range(latency_max, latency_min));
            response.value = y;
            responses.push_back(response);
          end
        end
      end
      if (x_delay > 0) begin
        // Cycles x_valid has been high without a transfer, up to this one.
        if (pins.rst_n && pins.x_valid && pins.x_ready) begin
          x_delay = 0;
          x_valid_cycles = 0;
        end else if (pins.rst_n && pins.x_valid) x_valid_cycles++;
        else x_valid_cycles = 0;
      end
      if (x_delay > 0) x_ready_next = (x_valid_cycles + 1 == x_delay);
      else x_ready_next = (xstall_percent == 0) || ($urandom_range(99, 0) >= xstall_percent);
      if (responses.size() > 0 && responses[0].due <= cycle + 1) begin
        y_valid_next = 1;
        y_data_next  = Y_W_MAX'(responses[0].value);
      end else begin
        // Data is random while not valid: the design must not look at it.
        y_valid_next = 0;
        y_data_next  = Y_W_MAX'($urandom) & Y_W_MAX'(cfg.num_resp - 1);
      end
    endfunction
  endclass

endpackage
