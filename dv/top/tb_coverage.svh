// Test plan cover points

class tb_coverage;
  // Events seen during the traffic
  typedef enum int {
    EVENT_SHADOW_WRITE_IN_BURST   = 1,
    EVENT_RW_WRITE_IN_BURST       = 2,
    EVENT_UPDATE_REQUEST_IN_BURST = 3,
    EVENT_REFUSED_WHILE_PENDING   = 4,
    EVENT_UPDATE_APPLIED_AFTER    = 5,
    EVENT_ABORT_IN_BURST          = 6,
    EVENT_RESET_INITIAL           = 7,
    EVENT_RESET_IN_BURST          = 8,
    EVENT_RESET_BETWEEN_BURSTS    = 9,
    EVENT_RESET_FIRST_CYCLE       = 10,
    EVENT_FIFO_FULL               = 11,
    EVENT_LOST_BURST              = 12,
    EVENT_PATHS_MERGE             = 13,
    EVENT_PATHS_SPLIT             = 14,
    EVENT_SKIP_MID_DWELL          = 15,
    EVENT_REPEAT_MID_DWELL        = 16,
    EVENT_LONG_STALL              = 17,
    EVENT_DECOY_BURST             = 18
  } event_e;

  // Configuration of the seed
  covergroup cg_config with function sample (
      int sf_class,
      bit coprime,
      int code_class,
      int degree_class,
      bit dqpsk,
      bit triggered,
      int levels_class,
      int paths,
      int doppler_class,
      int ppm_class,
      int preamble_class,
      int uw_class,
      bit uw_errors,
      int data_class,
      bit near_point,
      int rate_class,
      bit backpressure,
      bit dot_disc
  );
    cp_sf: coverpoint sf_class {
      bins sf_4 = {0};
      bins power_of_two = {1};
      bins not_power_of_two = {2};
      bins sf_257_to_4096 = {3};
      bins sf_4097_to_65535 = {4};
      bins sf_65536 = {5};
    }
    cp_coprime: coverpoint coprime {bins coprime_to_period = {1}; bins common_factor = {0};}
    cp_code: coverpoint code_class {
      bins gold_short = {0}; bins gold_long = {1}; bins stored_short = {2}; bins stored_long = {3};
    }
    cp_degree: coverpoint degree_class {
      bins degree_4_to_10 = {1}; bins degree_11_to_18 = {2}; bins degree_19_to_24 = {3};
    }
    cp_modulation: coverpoint dqpsk {bins dbpsk = {0}; bins dqpsk = {1};}
    cp_search: coverpoint triggered {bins periodic = {0}; bins triggered = {1};}
    cp_levels: coverpoint levels_class {
      bins one = {1}; bins two_or_three = {2}; bins four_to_eight = {3};
    }
    cp_paths: coverpoint paths {bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};}
    cp_doppler: coverpoint doppler_class {
      bins near_centre = {0}; bins bin_edge = {1}; bins elsewhere = {2};
    }
    cp_ppm: coverpoint ppm_class {
      bins minus_200 = {0}; bins negative = {1}; bins positive = {2}; bins plus_200 = {3};
    }
    cp_preamble: coverpoint preamble_class {
      bins formula = {0}; bins formula_plus_64 = {1}; bins with_margin = {2}; bins one_symbol = {3};
    }
    cp_uw_length: coverpoint uw_class {
      bins one_symbol = {0}; bins up_to_15 = {1}; bins up_to_32 = {2}; bins up_to_64 = {3};
    }
    cp_uw_errors: coverpoint uw_errors {bins none = {0}; bins some = {1};}
    cp_data: coverpoint data_class {
      bins one = {0}; bins two_or_three = {1}; bins up_to_100 = {2}; bins over_100 = {3};
    }
    cp_snr: coverpoint near_point {bins within_2db = {1}; bins above_2db = {0};}
    cp_rate: coverpoint rate_class {bins full = {0}; bins half = {1}; bins other = {2};}
    cp_backpressure: coverpoint backpressure {bins always_ready = {0}; bins random_ready = {1};}
    cp_discriminator: coverpoint dot_disc {bins power = {0}; bins dot_product = {1};}
  endgroup

  // Stimulus and response events
  covergroup cg_event with function sample (int kind);
    cp_event: coverpoint kind {
      bins shadow_write_in_burst = {EVENT_SHADOW_WRITE_IN_BURST};
      bins rw_write_in_burst = {EVENT_RW_WRITE_IN_BURST};
      bins update_request_in_burst = {EVENT_UPDATE_REQUEST_IN_BURST};
      bins refused_while_pending = {EVENT_REFUSED_WHILE_PENDING};
      bins update_applied_after_burst = {EVENT_UPDATE_APPLIED_AFTER};
      bins abort_in_burst = {EVENT_ABORT_IN_BURST};
      bins reset_initial = {EVENT_RESET_INITIAL};
      bins reset_in_burst = {EVENT_RESET_IN_BURST};
      bins reset_between_bursts = {EVENT_RESET_BETWEEN_BURSTS};
      bins reset_first_cycle_access_and_sample = {EVENT_RESET_FIRST_CYCLE};
      bins fifo_full = {EVENT_FIFO_FULL};
      bins lost_burst = {EVENT_LOST_BURST};
      bins paths_merge = {EVENT_PATHS_MERGE};
      bins paths_split = {EVENT_PATHS_SPLIT};
      bins skip_mid_dwell = {EVENT_SKIP_MID_DWELL};
      bins repeat_mid_dwell = {EVENT_REPEAT_MID_DWELL};
      bins long_stall = {EVENT_LONG_STALL};
      bins decoy_burst = {EVENT_DECOY_BURST};
    }
  endgroup

  // Report status with its truncation code, and the fingers that contributed
  covergroup cg_report with function sample (int status, int trunc, int fingers);
    cp_status: coverpoint status * 8 + trunc {
      bins complete = {0};
      bins uw_miss = {8};
      bins truncated_overflow = {17};
      bins truncated_reacq_timeout = {18};
      bins truncated_abort = {19};
      bins lost_summary = {28};
    }
    cp_fingers: coverpoint fingers {
      bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};
    }
  endgroup

  // Channel states and the transitions between two polls of STATUS
  covergroup cg_state with function sample (int state);
    cp_state: coverpoint state {
      bins idle = {STATE_IDLE};
      bins search = {STATE_SEARCH};
      bins verify = {STATE_VERIFY};
      bins handoff = {STATE_HANDOFF};
      bins track = {STATE_TRACK};
      bins reacq = {STATE_REACQ};
    }
  endgroup

  covergroup cg_transition with function sample (int from, int to);
    cp_transition: coverpoint from * 8 + to {
      bins idle_search = {STATE_IDLE * 8 + STATE_SEARCH};
      bins search_verify = {STATE_SEARCH * 8 + STATE_VERIFY};
      bins verify_search = {STATE_VERIFY * 8 + STATE_SEARCH};
      bins verify_handoff = {STATE_VERIFY * 8 + STATE_HANDOFF};
      bins search_handoff = {STATE_SEARCH * 8 + STATE_HANDOFF};
      bins handoff_track = {STATE_HANDOFF * 8 + STATE_TRACK};
      bins track_search = {STATE_TRACK * 8 + STATE_SEARCH};
      bins track_reacq = {STATE_TRACK * 8 + STATE_REACQ};
      bins reacq_track = {STATE_REACQ * 8 + STATE_TRACK};
      bins reacq_search = {STATE_REACQ * 8 + STATE_SEARCH};
      bins to_idle = {
        STATE_SEARCH * 8 + STATE_IDLE,
        STATE_VERIFY * 8 + STATE_IDLE,
        STATE_HANDOFF * 8 + STATE_IDLE,
        STATE_TRACK * 8 + STATE_IDLE,
        STATE_REACQ * 8 + STATE_IDLE
      };
    }
  endgroup

  function new();
    cg_config = new();
    cg_event = new();
    cg_report = new();
    cg_state = new();
    cg_transition = new();
  endfunction

  // Sort the drawn configuration into its classes
  function void sample_config(tb_settings settings, tb_random draw);
    int  sf_class;
    int  code_class;
    int  degree_class = 0;
    int  doppler_class;
    int  ppm_class;
    int  preamble_class;
    int  uw_class;
    int  data_class;
    int  rate_class;
    int  levels_class;
    real fraction = settings.freq_bins - $floor(settings.freq_bins);
    int  sf = settings.sf;
    int  data = draw.data_first < draw.data_later ? draw.data_first : draw.data_later;
    if (sf == 4) sf_class = 0;
    else if (sf <= 256 && (sf & (sf - 1)) == 0) sf_class = 1;
    else if (sf <= 300 && (sf & (sf - 1)) != 0) sf_class = 2;
    else if (sf <= 4096) sf_class = 3;
    else if (sf < 65536) sf_class = 4;
    else sf_class = 5;
    code_class = (settings.stored ? 2 : 0) + (settings.period > 64 * settings.segments ? 1 : 0);
    if (!settings.stored)
      degree_class = settings.degree <= 10 ? 1 : (settings.degree <= 18 ? 2 : 3);
    if (fraction > 0.499 && fraction < 0.501) doppler_class = 1;
    else if (settings.freq_bins > -0.5 && settings.freq_bins < 0.5) doppler_class = 0;
    else doppler_class = 2;
    if (settings.ppm <= -199.999) ppm_class = 0;
    else if (settings.ppm < 0.0) ppm_class = 1;
    else if (settings.ppm < 199.999) ppm_class = 2;
    else ppm_class = 3;
    if (draw.preamble_kind == "formula") preamble_class = 0;
    else if (draw.preamble_kind == "formula plus up to 64 chips") preamble_class = 1;
    else if (draw.preamble_kind == "formula plus margin") preamble_class = 2;
    else preamble_class = 3;
    if (settings.uw_length == 1) uw_class = 0;
    else if (settings.uw_length <= 15) uw_class = 1;
    else if (settings.uw_length <= 32) uw_class = 2;
    else uw_class = 3;
    if (data == 1) data_class = 0;
    else if (data <= 3) data_class = 1;
    else if (data <= 100) data_class = 2;
    else data_class = 3;
    if (settings.rate >= 1.0) rate_class = 0;
    else if (settings.rate == 0.5) rate_class = 1;
    else rate_class = 2;
    levels_class = settings.levels == 1 ? 1 : (settings.levels <= 3 ? 2 : 3);
    cg_config.sample(sf_class, tb_random::gcd(sf, settings.period) == 1, code_class, degree_class,
                     settings.dqpsk, settings.triggered, levels_class, settings.paths,
                     doppler_class, ppm_class, preamble_class, uw_class, settings.uw_max_err > 0,
                     data_class, draw.margin_db < 2.0, rate_class, settings.ready_percent < 100,
                     settings.dot_disc);
  endfunction

  function void sample_event(event_e kind);
    cg_event.sample(int'(kind));
  endfunction

  function void sample_report(int status, int trunc, int mask);
    cg_report.sample(status, trunc, $countones(mask));
  endfunction

  function void sample_state(int previous, int state);
    cg_state.sample(state);
    if (previous >= 0 && previous != state) cg_transition.sample(previous, state);
  endfunction
endclass
