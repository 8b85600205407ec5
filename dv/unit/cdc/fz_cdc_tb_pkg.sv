package fz_cdc_tb_pkg;

  timeunit 1fs; timeprecision 1fs;

  // clock periods in fs, nominal and at +-100 ppm of the wide clock
  localparam longint CORE_PERIOD = 64'd3_200_000;
  localparam longint WIDE_PERIOD = 64'd2_560_000;
  localparam longint WIDE_PERIOD_FAST = 64'd2_559_744;
  localparam longint WIDE_PERIOD_SLOW = 64'd2_560_256;

  // xorshift32, so that both simulators draw the same stimulus from one seed
  function automatic int unsigned draw(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned draw_range(ref int unsigned state, input int unsigned low,
                                             input int unsigned high);
    return low + draw(state) % (high - low + 1);
  endfunction

  function automatic bit draw_percent(ref int unsigned state, input int unsigned percent);
    return draw(state) % 100 < percent;
  endfunction

  function automatic int unsigned seed_state(input int seed, input int stream);
    int unsigned state;
    state = 32'h9E37_79B9 ^ (int'(seed) * 32'h85EB_CA6B) ^ (stream * 32'hC2B2_AE35);
    if (state == 0) state = 32'h1234_5678;
    repeat (8) void'(draw(state));
    return state;
  endfunction

endpackage
