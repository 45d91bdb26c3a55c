// every process that draws stimulus owns a stream, seeded from the run's seed
// and the stream's name. a change of process order, as under coverage, then
// leaves the stimulus of each process unchanged
class mdk_tb_random;
  longint unsigned state;

  function new(input string name);
    int seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    state = 64'hcbf29ce484222325 ^ longint'(unsigned'(seed));
    for (int index = 0; index < name.len(); index++)
      state = (state ^ longint'(name[index])) * 64'h00000100000001b3;
  endfunction

  // splitmix64
  function int unsigned next();
    longint unsigned mixed;
    state = state + 64'h9e3779b97f4a7c15;
    mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hbf58476d1ce4e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d049bb133111eb;
    mixed = mixed ^ (mixed >> 31);
    return mixed[63:32];
  endfunction

  // same bounds as $urandom_range
  function int unsigned range(input int unsigned high, input int unsigned low = 0);
    int unsigned first;
    int unsigned last;
    first = high < low ? high : low;
    last = high < low ? low : high;
    return first + 32'(longint'(next()) % (longint'(last) - longint'(first) + 1));
  endfunction
endclass
