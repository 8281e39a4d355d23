// Every process draws from a seeded generator of its own, so that its draws depend neither on
// the order in which processes run nor on other users of the simulator's shared generator,
// which can differ between the RTL and the netlist builds.
class random_source;
  local longint unsigned state;

  function new(input int unsigned seed, input int unsigned stream);
    state = {seed, stream};
  endfunction

  // splitmix64
  function longint unsigned next();
    longint unsigned mixed;
    state += 64'h9e37_79b9_7f4a_7c15;
    mixed = state;
    mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
    return mixed ^ (mixed >> 31);
  endfunction

  function int range(input int low, input int high);
    longint unsigned span;
    span = 64'(high - low) + 1;
    return low + int'(next() % span);
  endfunction

  function int unsigned word();
    return 32'(next() >> 32);
  endfunction
endclass
