#!/usr/bin/env python3
# Rake combining gain with two equal paths

import argparse
from pathlib import Path

import target_common as common
from snf_model import floating

TARGET_GAIN_DB = 2.0
SF = 16


def equivalent_ebn0(results):
    errors = common.total(results, "errors")
    bits = common.total(results, "bits")
    if errors == 0 or bits == 0:
        raise SystemExit(f"target_rake: {errors} errors in {bits} bits cannot place the BER on the curve")
    return floating.ebn0_for_ber(errors / bits, True), errors, bits


def main():
    parser = argparse.ArgumentParser(description="Rake gain of at least 2 dB, two equal paths 3 chips apart")
    parser.add_argument("--runs", type=int, default=16)
    parser.add_argument("--build", default=str(common.ROOT / "build" / "targets" / "tb_top"))
    args = parser.parse_args()

    folder = Path(args.build)
    binary = common.build(folder)
    chip_snr = float(floating.chip_snr_from_ebn0(7.0, SF, True))
    common_args = ["+test=burst", "+dqpsk=1", f"+sf={SF}", f"+snr={chip_snr:.3f}", "+bursts=4", "+data=1000",
                   "+max_errors=1000000"]
    seeds = list(range(200, 200 + args.runs))
    # Compare one finger and the rake on the same two-path channel; a path
    # threshold of 0xFFFF keeps the path search from adding fingers
    two_paths = ["+paths=2", "+delay0=0", "+delay1=3", "+gain1=1.0"]
    single = common.run_many(binary, folder, "rake_one_finger", seeds,
                             common_args + two_paths + ["+path_thresh=ffff"])
    double = common.run_many(binary, folder, "rake_fingers", seeds, common_args + two_paths)
    one, e1, b1 = equivalent_ebn0(single)
    two, e2, b2 = equivalent_ebn0(double)
    gain = two - one
    print(f"target_rake: one finger {e1}/{b1} errors (equivalent Eb/N0 {one:.2f} dB), "
          f"rake {e2}/{b2} (equivalent {two:.2f} dB)")
    print(f"target_rake: measured rake gain {gain:.2f} dB, target >= {TARGET_GAIN_DB} dB")
    ok = gain >= TARGET_GAIN_DB
    print(f"target_rake: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    raise SystemExit(main())
