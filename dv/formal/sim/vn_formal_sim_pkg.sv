package vn_formal_sim_pkg;

  // Seeds the random generator of the calling process, so it must be called from the process
  // that draws the stimulus.
  function automatic void seed_random();
    int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
  endfunction

  // width in whole words of 32 bits
  function automatic logic [2047:0] random_bits(int unsigned width);
    logic [2047:0] bits = '0;
    for (int i = 0; i < width; i += 32) begin
      bits[i+:32] = $urandom;
    end
    return bits;
  endfunction

endpackage
