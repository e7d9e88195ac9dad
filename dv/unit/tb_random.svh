// Included inside a testbench module that declares seed.
  function automatic int rnd(input int range);
    int value;
    value = $random(seed);
    if (value < 0) value = -value;
    return (range <= 1) ? 0 : value % range;
  endfunction

  function automatic bit chance(input int percent);
    return rnd(100) < percent;
  endfunction
