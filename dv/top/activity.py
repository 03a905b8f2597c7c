import os
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
for path in (ROOT / "dv" / "common", ROOT / "dv", ROOT / "dv" / "tb", ROOT / "dv" / "top"):
    sys.path.insert(0, str(path))

from cocotb_tools.check_results import get_results  # noqa: E402

import sim  # noqa: E402
import test_top  # noqa: E402


COUNT = re.compile(r"\((T0|T1|TX|TZ|TB|TC|IG|DURATION) (\d+)\)")


def simulate(module, tests, stop=""):
    env = {"ONX_PARAMS": "", "ONX_RANDOM_OPS": str(test_top.RANDOM_OPS), "ONX_ACTIVITY_STOP": stop}
    if tests:
        env["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(tests) + r")$"
    run_dir = sim.BUILD / "activity" / "_".join([module] + tests + ([stop] if stop else []))
    (run_dir / "dump.saif").unlink(missing_ok=True)
    os.environ["WAVES"] = "1"
    results = sim.run("onx_top", module, test_top.sources(), run_dir, "activity_top", seed=1,
                      extra_env=env, extra_args=["--trace-saif", "--trace-underscore"], public=test_top.PUBLIC)

    # the activity of a failing or empty run is no measurement
    total, failed = get_results(results)
    if total == 0 or failed:
        sys.exit(f"{module}: {failed} of {total} tests failed")
    if not (run_dir / "dump.saif").exists():
        sys.exit(f"{module}: the simulation wrote no activity file")
    return run_dir / "dump.saif"


def subtract(start, end, out):
    """Activity between the two marks: the runs are identical up to the first mark, so every count of
    the shorter run is taken from the same line of the longer one."""
    with open(start) as first, open(end) as second, open(out, "w") as window:
        for number, (early, late) in enumerate(zip(first, second, strict=True), 1):
            early_counts = COUNT.findall(early)
            late_counts = COUNT.findall(late)
            if COUNT.sub("", early) != COUNT.sub("", late) or [k for k, _ in early_counts] != [k for k, _ in late_counts]:
                sys.exit(f"line {number}: the two activity runs differ in structure")

            def difference(match, counts=iter(early_counts)):
                key, value = next(counts)
                delta = int(match.group(2)) - int(value)
                if delta < 0:
                    sys.exit(f"line {number}: {key} fell from {value} to {match.group(2)}, so the runs diverged")
                return f"({key} {delta})"

            window.write(COUNT.sub(difference, late))


def main():
    arguments = sys.argv[1:]
    window = "--window" in arguments
    arguments = [argument for argument in arguments if argument != "--window"]
    if not arguments:
        sys.exit("usage: activity.py [--window] MODULE [TEST ...]")
    module, tests = arguments[0], arguments[1:]
    if not window:
        print(simulate(module, tests))
        return
    start = simulate(module, tests, "start")
    end = simulate(module, tests, "end")
    out = sim.BUILD / "activity" / "_".join([module] + tests + ["window"]) / "window.saif"
    out.parent.mkdir(parents=True, exist_ok=True)
    subtract(start, end, out)
    print(out)


if __name__ == "__main__":
    main()
