import sys
from pathlib import Path

TOP = Path(__file__).resolve().parent
if str(TOP) not in sys.path:
    sys.path.insert(0, str(TOP))

from test_top import run  # noqa: E402


def test_smoke():
    run("tb_env_smoke")
