// Burst transmitter

class tb_transmitter;
  tb_settings settings;
  tb_code code;

  function new(tb_settings settings, tb_code code);
    this.settings = settings;
    this.code = code;
  endfunction

  // Turn a DBPSK bit or a DQPSK dibit into quarter turns
  static function int phase_step(bit dqpsk, bit first, bit second);
    if (!dqpsk) return first ? 2 : 0;
    case ({
      first, second
    })
      2'b00:   return 0;
      2'b01:   return 1;
      2'b11:   return 2;
      default: return 3;
    endcase
  endfunction

  // Build the preamble, unique word and random data of one burst
  function tb_burst make(int index, int data_symbols);
    tb_burst burst = new();
    int per_symbol = settings.bits_per_symbol();
    int symbol = 0;
    int phase = 0;
    burst.index = index;
    burst.dqpsk = settings.dqpsk;
    burst.sf = settings.sf;
    burst.lead_chips = settings.lead_chips;
    burst.code_start = int'(((longint'(settings.code_start) + longint'(index) * settings.code_step) %
                             settings.period + settings.period) % settings.period);
    burst.preamble_symbols = (settings.preamble_chips() - settings.lead_chips) / settings.sf;
    burst.uw_length = settings.uw_length;
    burst.data_symbols = data_symbols;
    burst.uw_bits = new[settings.uw_bits()];
    burst.data_bits = new[data_symbols * per_symbol];
    foreach (burst.uw_bits[i]) burst.uw_bits[i] = settings.uw_pattern[i];
    foreach (burst.data_bits[i])
    burst.data_bits[i] = (settings.data_fill >= 0) ? settings.data_fill[0] : $urandom & 1;
    burst.quarter = new[burst.symbols()];
    burst.total_chips = burst.lead_chips + longint'(burst.symbols()) * burst.sf;

    // Differentially encode from the last preamble symbol
    for (int i = 0; i < burst.preamble_symbols; i++) burst.quarter[symbol++] = 0;
    for (int i = 0; i < burst.uw_length; i++) begin
      phase = (phase + phase_step(
          burst.dqpsk,
          burst.uw_bits[i*per_symbol],
          burst.dqpsk ? burst.uw_bits[i*per_symbol+1] : 1'b0
      )) % 4;
      burst.quarter[symbol++] = byte'(phase);
    end
    for (int i = 0; i < data_symbols; i++) begin
      phase = (phase + phase_step(
          burst.dqpsk,
          burst.data_bits[i*per_symbol],
          burst.dqpsk ? burst.data_bits[i*per_symbol+1] : 1'b0
      )) % 4;
      burst.quarter[symbol++] = byte'(phase);
    end
    return burst;
  endfunction

  // Complex chip value of chip n
  function void chip(tb_burst burst, longint n, output real re, output real im);
    int sign = code.sign(n + burst.code_start);
    case (burst.chip_quarter(
        n
    ))
      0: begin
        re = sign;
        im = 0.0;
      end
      1: begin
        re = 0.0;
        im = sign;
      end
      2: begin
        re = -sign;
        im = 0.0;
      end
      default: begin
        re = 0.0;
        im = -sign;
      end
    endcase
  endfunction
endclass
