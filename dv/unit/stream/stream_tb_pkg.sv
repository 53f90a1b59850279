// Random numbers that repeat across simulators for one seed

package stream_tb_pkg;

  class stream_random;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h2545_f491 : seed;
      // Spread small seeds before the first draw
      repeat (8) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : next() % limit;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + below(high - low + 1);
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction
  endclass

endpackage
