"""Crest-factor targets measured on the RTL output."""

import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent


def test_papr_and_evm_targets():
    result = subprocess.run([sys.executable, str(HERE / "measure_papr.py"), "--build", "large"],
                            capture_output=True, text=True)
    print(result.stdout)
    assert result.returncode == 0, result.stdout + result.stderr
    assert "RTL and model DAC streams identical" in result.stdout
