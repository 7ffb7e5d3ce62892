# Accuracy script smoke run

import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]


def test_accuracy_smoke():
    # Run a few hundred blocks per point so the script keeps working
    result = subprocess.run([sys.executable, str(ROOT / "dv" / "accuracy.py"), "--smoke"],
                            capture_output=True, text=True, timeout=300)
    print(result.stdout)
    assert result.returncode == 0, result.stdout + result.stderr


def test_timing_study():
    # Check the fast-node study still meets the attempt budget
    result = subprocess.run([sys.executable, str(ROOT / "dv" / "timing_study.py")],
                            capture_output=True, text=True, timeout=120)
    print(result.stdout)
    assert result.returncode == 0, result.stdout + result.stderr
