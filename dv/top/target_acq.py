#!/usr/bin/env python3
# Acquisition Pd target against the floating model

import argparse
from pathlib import Path

import target_common as common
from snf_model import floating

TARGET_PD = 0.9
PFA = 1e-4
MARGIN_DB = 1.0
SEGMENTS = 16
WINDOW = 256

# Carrier offset in bins and timing error in chips of each point
POINTS = {
    "bin_centre": (0.0, 0.0),
    "bin_edge": (0.5, 0.0),
    "bin_edge_quarter_chip": (0.5, 0.25),
}


def main():
    parser = argparse.ArgumentParser(description="Pd 0.9 at 1e-4 false alarms per cell within 1 dB of the model")
    parser.add_argument("--bursts", type=int, default=1000)
    parser.add_argument("--per-run", type=int, default=20)
    parser.add_argument("--build", default=str(common.ROOT / "build" / "targets" / "tb_top"))
    args = parser.parse_args()

    folder = Path(args.build)
    binary = common.build(folder)
    threshold = floating.acq_threshold_register(1, PFA)
    failed = False
    for name, (freq, timing) in POINTS.items():
        # The nearest bin and offset hold the signal; the model loses the scalloping and the timing error
        model_snr = floating.acq_snr_for_pd(TARGET_PD, SEGMENTS, 1, PFA, freq_bins=freq, bin_=0,
                                            timing_chips=timing)
        chip_snr = model_snr + MARGIN_DB
        plusargs = ["+test=burst", "+dqpsk=1", "+sf=16", "+triggered=1", "+degree=18", "+poly_a=81",
                    "+fill_a=3ffff", "+poly_b=27", "+fill_b=1", "+period=262143", f"+segments={SEGMENTS}",
                    f"+window={WINDOW}", "+levels=1", "+k1=1", f"+t1={threshold:x}", f"+freq={freq}",
                    f"+delay0={timing}", f"+snr={chip_snr:.3f}", f"+bursts={args.per_run}", "+data=16",
                    "+allow_uw_miss=1", "+max_errors=1000000", "+drain=20000"]
        seeds = list(range(1000, 1000 + (args.bursts + args.per_run - 1) // args.per_run))
        results = common.run_many(binary, folder, f"acq_{name}", seeds, plusargs)
        bursts = common.total(results, "bursts")
        detected = sum(len(r["matched"]) for r in results)
        pd = detected / bursts
        false_alarms = common.total(results, "false_alarms")
        print(f"target_acq: {name}: model needs {model_snr:.2f} dB chip SNR for Pd {TARGET_PD}, "
              f"measured Pd {pd:.3f} ({detected} of {bursts}) at {chip_snr:.2f} dB, "
              f"{false_alarms} false hand-offs")
        print(f"target_acq: {name}: target Pd >= {TARGET_PD} at the model's SNR + {MARGIN_DB} dB, "
              f"threshold 0x{threshold:04x} for {PFA:.0e} per cell")
        failed |= pd < TARGET_PD or bursts < args.bursts
    print(f"target_acq: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
