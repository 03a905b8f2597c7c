import os
import re
import shlex
import subprocess
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
BUILD = Path(os.environ.get("ONX_BUILD", ROOT / "build"))

SEED = 5
CYCLES = 200000
# wall-clock limits with room for a small or heavily loaded machine
BUILD_SECONDS = 2400
RUN_SECONDS = 1800

# twins that fail on the RTL, with the reason
EXPECTED_FAILURES = {
    "pm_free": "onx_pm_link enters L1 when the phy reports entry in the cycle an Ack becomes owed, which "
               "its own pm_l1_only_quiet check does not allow",
}


def sby_configs():
    """Harness, parameters and sources of every proof task, as the .sby files give them."""
    configs = []
    for sby in sorted(HERE.glob("*.sby")):
        text = sby.read_text()
        files = {}
        section = None
        tasks = []
        scripts = {}
        for line in text.splitlines():
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            heading = re.fullmatch(r"\[(\w+)\]", line)
            if heading:
                section = heading.group(1)
                continue
            if section == "tasks":
                tasks.append(line.split()[0])
            elif section == "files":
                files[Path(line).name] = ROOT / line
            elif section == "script" and "read_slang" in line:
                task, _, command = line.partition(":") if re.match(r"^\w+:", line) else ("", "", line)
                scripts[task.strip()] = command.strip()
        for task in tasks or [""]:
            command = scripts.get(task, scripts.get(""))
            words = shlex.split(command)
            top = words[words.index("--top") + 1]
            params = [words[i + 1] for i, word in enumerate(words) if word == "-G"]
            sources = [files[word] for word in words if word.endswith(".sv")]
            name = sby.stem + (f"_{task}" if task else "")
            marks = [pytest.mark.xfail(reason=EXPECTED_FAILURES[name], strict=True)] \
                if name in EXPECTED_FAILURES else []
            configs.append(pytest.param(name, top, params, sources, id=name, marks=marks))
    return configs


@pytest.mark.parametrize("name,top,params,sources", sby_configs())
def test_formal_sim(name, top, params, sources):
    build = BUILD / "formal_sim" / name
    build.mkdir(parents=True, exist_ok=True)
    overrides = ",".join(f".{key}({value})" for key, value in (param.split("=") for param in params))
    command = [
        "verilator", "--binary", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-assign", "unique", "--x-initial", "unique",
        "--output-split", "5000", "--output-split-cfuncs", "5000",
        # a harness runs for seconds, so the C++ is built unoptimized, which halves its compile time
        "-CFLAGS", "-O0",
        "--top-module", "onx_formal_tb", f"-I{ROOT / 'rtl' / 'lib'}",
        f"-DHARNESS={top}", f"-DHARNESS_PARAMS=#({overrides})",
        f"-GCYCLES={CYCLES}", f"-GSEED={SEED}",
        "-Mdir", str(build / "obj"), "-o", "tb",
        *[str(source) for source in sources], str(HERE / "formal_tb.sv"),
    ]
    result = subprocess.run(command, capture_output=True, text=True, timeout=BUILD_SECONDS)
    assert result.returncode == 0, result.stdout[-4000:] + result.stderr[-4000:]

    run = subprocess.run([str(build / "obj" / "tb"), f"+verilator+seed+{SEED}"],
                         capture_output=True, text=True, timeout=RUN_SECONDS)
    output = run.stdout + run.stderr
    assert run.returncode == 0, output[-4000:]
    assert "%Error" not in output, output[-4000:]
    hits = re.search(r"HITS (\d+)", output)
    assert hits and int(hits.group(1)) > 0, output[-4000:]
