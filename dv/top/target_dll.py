#!/usr/bin/env python3
# DLL S-curve target for both discriminators

import argparse
import subprocess
import sys
from pathlib import Path

import target_common as common

# SF equal to the code period and dumps of one period, so every dump sees the
# code's periodic autocorrelation and no data transition within the preamble.
# MAG_SHIFT 12 keeps the noise-free acquisition peak below saturation, so the
# hand-off lands on the chip centre.
CHAIN = ["+sf=1023", "+dump_chips=1023", "+rate=1.0", "+preamble=300", "+data=16", "+bursts=1",
         "+mag_shift=12"]

CASES = {
    "power": ["+el_offset=32"],
    "dot": ["+dot_disc=1", "+el_offset=16"],
}


def main():
    parser = argparse.ArgumentParser(description="S-curve within 2% of the model, zero within 1/64 chip")
    parser.add_argument("--build", default=str(common.ROOT / "build" / "targets" / "tb_top"))
    args = parser.parse_args()

    folder = Path(args.build)
    binary = common.build(folder)
    failed = False
    for disc, extra in CASES.items():
        run = folder / f"dll_{disc}"
        print(f"target_dll: {disc} discriminator, sweeping finger 0", flush=True)
        simulation = common.run_one(binary, run, 32, ["+test=scurve", "+dll_k1=0", "+dll_k2=0", "+noise=0", *CHAIN,
                                                      *extra])
        if not simulation["passed"]:
            print(f"target_dll: the {disc} sweep did not end with TEST PASSED, see {run.name}/sim.log")
            failed = True
            continue
        offset = extra[-1].split("=")[1]
        result = subprocess.run([sys.executable, str(common.ROOT / "dv" / "model" / "check_scurve.py"), str(run),
                                 "--el-offset", offset, "--disc", disc], capture_output=True, text=True)
        print(result.stdout, end="")
        failed |= result.returncode != 0
    print(f"target_dll: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    raise SystemExit(main())
