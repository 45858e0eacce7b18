"""The job slots that .ci/run shares between its checks."""

import os
import stat


def shared():
    """Path and slot count of the fifo named in QAE_JOBSERVER ("path:count"), or None
    when the variable is unset or empty.

    A value that is set but is not a count of at least one slot and an existing fifo
    stops the run, because a check that quietly made slots of its own would load the
    machine past its cores.
    """
    value = os.environ.get("QAE_JOBSERVER", "")
    if not value:
        return None
    path, _, count = value.rpartition(":")
    if not (path and count.isdigit() and int(count) > 0):
        raise SystemExit(f"QAE_JOBSERVER={value} is not <fifo>:<slots>")
    if not (os.path.exists(path) and stat.S_ISFIFO(os.stat(path).st_mode)):
        raise SystemExit(f"QAE_JOBSERVER names {path}, which is not a fifo")
    return path, int(count)
