import os
import shlex
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILD = ROOT / "build" / "model"

# A command template with {files}, {top}, {plusargs} and {workdir}, taken from BLT_SIM when set.
DEFAULT = ("verilator --binary -j 0 -Wno-fatal --top-module {top} --Mdir {workdir}/obj {files}"
           " && {workdir}/obj/V{top} {plusargs}")


def run(files, top, plusargs, workdir):
    workdir = Path(workdir)
    workdir.mkdir(parents=True, exist_ok=True)
    command = os.environ.get("BLT_SIM", DEFAULT).format(
        files=" ".join(shlex.quote(str(f)) for f in files),
        top=top,
        plusargs=" ".join(shlex.quote(f"+{k}={v}") for k, v in plusargs.items()),
        workdir=shlex.quote(str(workdir)),
    )
    result = subprocess.run(command, shell=True, cwd=workdir, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"simulation failed ({result.returncode}):\n{command}\n{result.stdout[-3000:]}\n{result.stderr[-3000:]}")
    return result.stdout
