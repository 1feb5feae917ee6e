#!/usr/bin/env python3
# DQPSK BER target at SF 16 and 100 ppm

import argparse
from pathlib import Path

import numpy as np

import target_common as common
from snf_model import floating

TARGET_BER = 1e-3
MARGIN_DB = 1.5
SF = 16


def main():
    parser = argparse.ArgumentParser(description="DQPSK BER 1e-3 within 1.5 dB of ideal over 200,000 bits")
    parser.add_argument("--bits", type=int, default=200000)
    parser.add_argument("--build", default=str(common.ROOT / "build" / "targets" / "tb_top"))
    args = parser.parse_args()

    # Operate 1.5 dB above the ideal Eb/N0 for 1e-3
    ideal = floating.ebn0_for_ber(TARGET_BER, True)
    ebn0 = ideal + MARGIN_DB
    chip_snr = float(floating.chip_snr_from_ebn0(ebn0, SF, True))
    data = 1000
    runs = int(np.ceil(args.bits / (2 * data * 5)))
    print(f"target_ber: ideal Eb/N0 {ideal:.2f} dB, running at {ebn0:.2f} dB (chip SNR {chip_snr:.2f} dB), "
          f"{runs} runs of 5 bursts of {data} symbols", flush=True)

    folder = Path(args.build)
    print(f"target_ber: measuring commit {common.commit()}", flush=True)
    binary = common.build(folder)
    plusargs = ["+test=burst", "+dqpsk=1", f"+sf={SF}", "+ppm=100", "+freq=0.3", f"+snr={chip_snr:.3f}",
                "+bursts=5", f"+data={data}", "+max_errors=1000000"]
    results = common.run_many(binary, folder, "ber", list(range(101, 101 + runs)), plusargs)
    errors = common.total(results, "errors")
    erased = common.total(results, "erased_bits")
    undelivered = common.total(results, "undelivered_bits")
    bits = common.total(results, "bits")
    missing = sum(r["bursts"] - len(r["matched"]) for r in results)
    measured = errors / bits if bits else float("nan")
    low, high = floating.ber_interval(errors, bits, 2.0) if bits else (float("nan"),) * 2

    print(f"target_ber: measured BER {measured:.3e} ({errors} errors in {bits} bits, {erased} of them in erased "
          f"symbols and {undelivered} in symbols never delivered, 95% {low:.2e}..{high:.2e}), "
          f"{missing} bursts without a report")
    print(f"target_ber: target BER <= {TARGET_BER:.0e} at Eb/N0 {ebn0:.2f} dB over >= {args.bits} bits")
    ok = bits >= args.bits and measured <= TARGET_BER and missing == 0
    print(f"target_ber: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    raise SystemExit(main())
