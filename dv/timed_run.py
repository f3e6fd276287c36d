# =============================================================================
# timed_run.py : run a command with a time-out and its processor time
# =============================================================================
"""Run a command in its own process group and measure its processor time."""

import os
import signal
import subprocess
import threading
import time


def run_timed(command, cwd, env, timeout):
    """Return the exit code (None after a time-out), the output and the
    processor seconds of the command and every process it waited for.

    A time-out kills the whole process group, so the builds and simulations
    that the command started stop with it.
    """
    proc = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, start_new_session=True)
    chunks = []
    reader = threading.Thread(target=lambda: chunks.append(proc.stdout.read()))
    reader.start()
    end = time.time() + timeout
    while True:
        pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
        if pid or time.time() > end:
            break
        time.sleep(0.2)
    if not pid:
        os.killpg(proc.pid, signal.SIGKILL)
        _, status, usage = os.wait4(proc.pid, 0)
    # The process is reaped here, so Popen must not wait for its number again.
    proc.returncode = os.waitstatus_to_exitcode(status)
    reader.join()
    code = proc.returncode if pid else None
    return code, "".join(chunks), usage.ru_utime + usage.ru_stime
