// One transmitted burst

class tb_burst;
  int index;
  bit dqpsk;
  int sf;
  int lead_chips;
  int preamble_symbols;
  int uw_length;
  int data_symbols;
  bit uw_bits[];
  bit data_bits[];
  byte unsigned quarter[];
  longint total_chips;
  real start;
  // Code phase of the first chip
  int code_start = 0;

  // Filled in by the scoreboard
  int matched = 0;
  bit complete = 0;
  int delivered = 0;
  int seq_number = -1;

  function int symbols();
    return preamble_symbols + uw_length + data_symbols;
  endfunction

  function longint data_chip();
    return lead_chips + longint'(preamble_symbols + uw_length) * sf;
  endfunction

  // Code phase of data symbol 0, before the reduction modulo the period
  function longint data_phase();
    return data_chip() + code_start;
  endfunction

  // Quarter turns of chip n; lead chips share the first preamble phase
  function int chip_quarter(longint n);
    longint symbol = (n < lead_chips) ? 0 : (n - lead_chips) / sf;
    return quarter[symbol];
  endfunction

  function int bits_per_symbol();
    return dqpsk ? 2 : 1;
  endfunction

  function bit data_bit(int symbol, int which);
    return data_bits[symbol*bits_per_symbol()+which];
  endfunction
endclass
