// Every random choice of the testbench comes from this one generator, seeded
// by +seed, so that a run repeats exactly in either simulator.
class gv_rng;
    static bit [63:0] state = 64'h9e37_79b9_7f4a_7c15;

    static function void seed(int unsigned value);
        state = {32'h9e37_79b9, value} ^ 64'hd1b5_4a32_d192_ed03;
        if (state == 0) state = 1;
        repeat (8) void'(next());
    endfunction

    static function bit [63:0] next();
        state = state ^ (state << 13);
        state = state ^ (state >> 7);
        state = state ^ (state << 17);
        return state;
    endfunction

    // inclusive bounds
    static function int range(int low, int high);
        bit [63:0] span;
        if (high <= low) return low;
        span = 64'(high - low) + 1;
        return low + int'(next() % span);
    endfunction

    static function bit percent(int chance);
        return range(0, 99) < chance;
    endfunction
endclass
