// Spreading code

class tb_code;
  byte unsigned chips[];
  int period;

  // Build one period of the Gold pair
  function void make_gold(int degree, int poly_a, int fill_a, int poly_b, int fill_b, int period);
    int unsigned mask = (1 << degree) - 1;
    int unsigned state_a = fill_a & mask;
    int unsigned state_b = fill_b & mask;
    this.period = period;
    chips = new[period];
    for (int n = 0; n < period; n++) begin
      chips[n] = byte'((state_a ^ state_b) & 1);
      state_a  = (state_a >> 1) | (int'(^(state_a & poly_a & mask)) << (degree - 1));
      state_b  = (state_b >> 1) | (int'(^(state_b & poly_b & mask)) << (degree - 1));
    end
  endfunction

  // Draw a random stored code
  function void make_stored(int period);
    this.period = period;
    chips = new[period];
    foreach (chips[n]) chips[n] = byte'($urandom & 1);
  endfunction

  // Chip n of the stored-code window word
  function logic [31:0] word(int index);
    logic [31:0] value = 32'h0;
    for (int j = 0; j < 32; j++) if (32 * index + j < period) value[j] = chips[32*index+j][0];
    return value;
  endfunction

  function int sign(longint n);
    longint position = n % longint'(period);
    byte unsigned chip = chips[position];
    return (chip != 0) ? -1 : 1;
  endfunction
endclass
