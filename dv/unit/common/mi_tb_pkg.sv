// =============================================================================
// mi_tb_pkg.sv : random source and run control for unit testbenches
// =============================================================================

package mi_tb_pkg;

  localparam int MAX_BITS = 4096;

  // ===========================================================================
  // Seeded random source
  // ===========================================================================
  // The testbench keeps its own xorshift generator, so one seed gives one
  // stimulus sequence whatever the simulator draws for initial state.
  class mi_tb_random;
    local longint unsigned state;

    function new(input longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) begin
        state = 64'd1;
      end
      repeat (4) void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(input int unsigned limit);
      return (limit == 0) ? 0 : int'(next() % longint'(limit));
    endfunction

    function bit chance(input int unsigned percent);
      return below(100) < percent;
    endfunction

    function logic [MAX_BITS-1:0] bits(input int width);
      logic [MAX_BITS-1:0] value;
      value = '0;
      for (int i = 0; i < width; i += 64) begin
        value = (value << 64) | MAX_BITS'(next());
      end
      if (width < MAX_BITS) begin
        value &= (MAX_BITS'(1) << width) - 1;
      end
      return value;
    endfunction
  endclass

  // ===========================================================================
  // Run control
  // ===========================================================================
  function automatic longint unsigned run_seed();
    longint unsigned seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) begin
      seed = 1;
    end
    return seed;
  endfunction

  function automatic int unsigned max_cycles(input int unsigned default_limit);
    int unsigned limit;
    if (!$value$plusargs("max_cycles=%d", limit)) begin
      limit = default_limit;
    end
    return limit;
  endfunction

endpackage
