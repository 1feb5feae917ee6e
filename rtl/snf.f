rtl/snf_pkg.sv
rtl/snf_ram_sp.sv
rtl/snf_ram_1r1w.sv
rtl/snf_acq.sv
rtl/snf_acq_accum.sv
rtl/snf_acq_fft.sv
rtl/snf_acq_filter.sv
rtl/snf_acq_peaks.sv
rtl/snf_acq_ref.sv
rtl/snf_acq_seq.sv
rtl/snf_burst.sv
rtl/snf_burst_log2.sv
rtl/snf_burst_snr.sv
rtl/snf_burst_stamp.sv
rtl/snf_burst_uw.sv
rtl/snf_carrier.sv
rtl/snf_carrier_afc.sv
rtl/snf_carrier_fll.sv
rtl/snf_code.sv
rtl/snf_code_gen.sv
rtl/snf_code_jump.sv
rtl/snf_cordic.sv
rtl/snf_dwell.sv
rtl/snf_dwell_add.sv
rtl/snf_dwell_aim.sv
rtl/snf_dwell_compare.sv
rtl/snf_dwell_detect.sv
rtl/snf_dwell_fingers.sv
rtl/snf_dwell_handoff.sv
rtl/snf_dwell_fraction.sv
rtl/snf_dwell_bias.sv
rtl/snf_dwell_refine.sv
rtl/snf_dwell_fence.sv
rtl/snf_dwell_watch.sv
rtl/snf_dwell_path.sv
rtl/snf_dwell_runs.sv
rtl/snf_dwell_slew.sv
rtl/snf_dwell_span.sv
rtl/snf_dwell_verify.sv
rtl/snf_farrow.sv
rtl/snf_finger.sv
rtl/snf_finger_disc.sv
rtl/snf_finger_power.sv
rtl/snf_finger_lock.sv
rtl/snf_finger_loop.sv
rtl/snf_finger_weight.sv
rtl/snf_frontend.sv
rtl/snf_frontend_agc.sv
rtl/snf_frontend_dc.sv
rtl/snf_frontend_mixer.sv
rtl/snf_frontend_nco.sv
rtl/snf_frontend_rrc.sv
rtl/snf_frontend_sincos.sv
rtl/snf_interp.sv
rtl/snf_out.sv
rtl/snf_out_axis.sv
rtl/snf_out_desc.sv
rtl/snf_out_read.sv
rtl/snf_out_write.sv
rtl/snf_regs.sv
rtl/snf_symbol.sv
rtl/snf_symbol_bank_dir.sv
rtl/snf_symbol_bank.sv
rtl/snf_symbol_decide.sv
rtl/snf_symbol_weight.sv
rtl/snf_symbol_agree.sv
rtl/snf_symbol_deskew.sv
rtl/snf_symbol_finger.sv
rtl/snf_symbol_fine.sv
rtl/snf_symbol_hyp_finger.sv
rtl/snf_symbol_hyp.sv
rtl/snf_symbol_norm.sv
rtl/snf_symbol_timing.sv
rtl/snf_top.sv
