#!/usr/bin/env python3
"""Build and run the estimator unit testbenches under Verilator."""

import argparse
import concurrent.futures
import os
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
UNIT = ROOT / "dv" / "unit"
MODEL = ROOT / "dv" / "model"

# name, testbench folder, top, packages, parameters, C++ defines
CONFIGS = []

for m in (4, 8, 16):
    CONFIGS.append(
        dict(
            name=f"xcorr_solve_m{m}",
            bench="xcorr_solve",
            top="mth_xcorr_solve_tb",
            packages=["mth_pkg.sv", "mth_solve_tab_pkg.sv"],
            params={"M": m},
            defines={"TB_M": m},
            sources=[UNIT / "xcorr_solve" / "mth_xcorr_solve_tb.sv"],
            cpp=[UNIT / "xcorr_solve" / "tb_xcorr_solve.cpp", MODEL / "mth_est_model.cpp"],
        )
    )

for m in (4, 8, 16):
    CONFIGS.append(
        dict(
            name=f"guard_m{m}",
            bench="guard",
            top="mth_guard_tb",
            packages=["mth_pkg.sv"],
            params={"M": m},
            defines={"TB_M": m},
            sources=[
                RTL / "mth_guard_bank.sv",
                RTL / "mth_guard_stop.sv",
                RTL / "mth_guard.sv",
                UNIT / "guard" / "mth_guard_tb.sv",
            ],
            cpp=[UNIT / "guard" / "tb_guard.cpp"],
        )
    )

for m in (4, 8, 16):
    CONFIGS.append(
        dict(
            name=f"guard_det_m{m}",
            bench="guard_det",
            top="mth_guard_det_tb",
            packages=["mth_pkg.sv"],
            params={"M": m},
            defines={"TB_M": m},
            sources=[
                RTL / "mth_gainoff.sv",
                RTL / "mth_guard_det_scale.sv",
                RTL / "mth_guard_det_mac.sv",
                RTL / "mth_guard_det_quiet.sv",
                RTL / "mth_guard_det.sv",
                UNIT / "guard_det" / "mth_guard_det_tb.sv",
            ],
            cpp=[UNIT / "guard_det" / "tb_guard_det.cpp"],
        )
    )

# First stage on level samples, second stage on rounded x'
DERIV_BUILDS = [
    (8, 18, 0, 31),
    (8, 18, 0, 15),
    (16, 18, 0, 23),
    (16, 18, 0, 17),
    (32, 18, 0, 31),
    (32, 18, 0, 15),
    (8, 21, 3, 31),
    (16, 21, 3, 23),
    (32, 21, 3, 31),
]

for lanes, in_w, in_shift, taps in DERIV_BUILDS:
    CONFIGS.append(
        dict(
            name=f"deriv_l{lanes}_w{in_w}_s{in_shift}_t{taps}",
            bench="deriv",
            top="mth_deriv",
            packages=["mth_pkg.sv", "mth_deriv_coef_pkg.sv"],
            params={"LANES": lanes, "IN_W": in_w, "IN_SHIFT": in_shift, "TAPS": taps},
            defines={"TB_LANES": lanes, "TB_IN_W": in_w, "TB_IN_SHIFT": in_shift, "TB_TAPS": taps},
            sources=[RTL / "mth_deriv.sv"],
            cpp=[UNIT / "deriv" / "tb_deriv.cpp"],
        )
    )

# Skew stage against the model's lane arithmetic
for m, deriv2 in ((4, 1), (8, 1), (16, 1), (4, 0)):
    CONFIGS.append(
        dict(
            name=("skew_" if deriv2 else "skew_nox2_") + f"m{m}",
            bench="skew",
            top="mth_correct_skew",
            packages=["mth_pkg.sv"],
            params={"M": m, "DERIV2": deriv2},
            defines={"TB_M": m, "TB_DERIV2": deriv2},
            sources=[RTL / "mth_correct_skew_lane.sv", RTL / "mth_correct_skew.sv"],
            cpp=[
                UNIT / "skew" / "tb_skew.cpp",
                MODEL / "mth_model.cpp",
                MODEL / "mth_est_model.cpp",
                MODEL / "mth_loop_model.cpp",
                MODEL / "mth_model_coef.cpp",
            ],
        )
    )

# Clock gate wrapper, behavioural latch, in and out of test mode
CONFIGS.append(
    dict(
        name="clk_gate",
        bench="clk_gate",
        top="mth_clk_gate",
        packages=[],
        params={},
        defines={},
        sources=[RTL / "mth_clk_gate.sv"],
        cpp=[UNIT / "clk_gate" / "tb_clk_gate.cpp"],
    )
)

# Event counters past their limits, CMD.CLR and its collision with a commit
for m in (4, 8):
    CONFIGS.append(
        dict(
            name=f"regs_status_m{m}",
            bench="regs_status",
            top="mth_regs_status_tb",
            packages=["mth_pkg.sv"],
            params={"M": m},
            defines={"TB_M": m},
            sources=[RTL / "mth_regs_status.sv", UNIT / "regs_status" / "mth_regs_status_tb.sv"],
            cpp=[UNIT / "regs_status" / "tb_regs_status.cpp"],
        )
    )

# Phase counter of the sequencer past 0xFFFF, with the TOUT cause
for m in (4, 8):
    CONFIGS.append(
        dict(
            name=f"pwrseq_m{m}",
            bench="pwrseq",
            top="mth_pwrseq_tb",
            packages=["mth_pkg.sv"],
            params={"M": m},
            defines={"TB_M": m},
            sources=[
                RTL / "mth_pwrseq_settle.sv",
                RTL / "mth_pwrseq.sv",
                RTL / "mth_regs_status.sv",
                UNIT / "pwrseq" / "mth_pwrseq_tb.sv",
            ],
            cpp=[UNIT / "pwrseq" / "tb_pwrseq.cpp"],
        )
    )


def coefficient_document(taps):
    """Table row, largest relative error and rounding margin for TAPS from the coefficient document."""
    doc = ROOT / "doc" / "deriv_coefficients.rst"
    if not doc.exists():
        return None
    half = (taps - 1) // 2
    table = None
    bound = None
    for line in doc.read_text().splitlines():
        words = line.split()
        if not words or words[0] != str(taps):
            continue
        if table is None and len(words) == half + 1:
            table = [int(w) for w in words[1:]]
        elif len(words) == 6 and "e" in words[2]:
            bound = float(words[2])
    if table is None or bound is None:
        return None
    # Output rounding, 1/2 LSB; the input rounding is added by the bench from the table
    return table, bound, 0.5


def run_config(config, build_root, jobs):
    build = build_root / config["name"]
    build.mkdir(parents=True, exist_ok=True)
    log = build / "run.log"
    missing = [str(p) for p in [RTL / pkg for pkg in config["packages"]] if not p.exists()]
    if missing:
        log.write_text("missing: " + " ".join(missing) + "\n")
        return config["name"], False, "missing " + ", ".join(Path(p).name for p in missing), 0.0

    defines = " ".join(f"-D{k}={v}" for k, v in config["defines"].items())
    cflags = f"-O2 -std=c++17 -I{MODEL} -I{UNIT / 'common'} {defines}"
    command = [
        "verilator",
        "--cc",
        "--exe",
        "--build",
        "-j",
        str(jobs),
        "--assert",
        "--x-assign",
        "unique",
        "--x-initial",
        "unique",
        # The RTL is linted by make lint; here warnings of the testbench
        # wrappers must not stop a build.
        "-Wno-fatal",
        "--top-module",
        config["top"],
        "--Mdir",
        str(build / "obj"),
        "-y",
        str(RTL),
        "+libext+.sv",
        "-CFLAGS",
        cflags,
    ]
    command += [f"-G{k}={v}" for k, v in config["params"].items()]
    command += [str(RTL / pkg) for pkg in config["packages"]]
    command += [str(s) for s in config["sources"]]
    command += [str(c) for c in config["cpp"]]

    plusargs = []
    if config["bench"] == "deriv":
        document = coefficient_document(config["params"]["TAPS"])
        if document is None:
            log.write_text("no table or accuracy row in the coefficient document\n")
            return config["name"], False, "coefficient document incomplete", 0.0
        table, bound, margin = document
        plusargs = [
            f"+rel_bound={bound}",
            f"+margin={margin}",
            "+doc_coef=" + ",".join(str(v) for v in table),
        ]

    start = time.time()
    with open(log, "w") as out:
        out.write(" ".join(command) + "\n")
        out.flush()
        built = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT)
        if built.returncode != 0:
            return config["name"], False, "build failed", time.time() - start
        binary = build / "obj" / f"V{config['top']}"
        result = subprocess.run(
            [str(binary), "+verilator+rand+reset+2", "+verilator+seed+7"] + plusargs,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
        )
        out.write(result.stdout)
    summary = result.stdout.strip().splitlines()[-1] if result.stdout.strip() else "no output"
    return config["name"], result.returncode == 0, summary, time.time() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "unit"))
    parser.add_argument("--only", help="run configurations whose name contains this text")
    parser.add_argument("--workers", type=int, default=4)
    args = parser.parse_args()

    configs = [c for c in CONFIGS if not args.only or args.only in c["name"]]
    if not configs:
        print("no configuration matched")
        return 1
    build_root = Path(args.build)
    jobs = max(1, (os.cpu_count() or 8) // args.workers)

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.workers) as pool:
        futures = [pool.submit(run_config, c, build_root, jobs) for c in configs]
        for future in futures:
            name, ok, summary, seconds = future.result()
            print(f"{'pass' if ok else 'FAIL'} {name:28s} {seconds:6.1f} s  {summary}")
            failed += not ok
    print(f"{len(configs) - failed} of {len(configs)} unit configurations passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
