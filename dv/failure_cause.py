import pathlib
import re
import shutil

# A full disk or a killed compiler ends a test with make's exit 2, deep in a long build log, so the
# runners name these causes on a line of their own.
DISK_FULL = re.compile(r"No space left on device|Disk quota exceeded")
KILLED = re.compile(r"Killed signal terminated program|\] Killed$|Error 137$", re.MULTILINE)
LOW_DISK_MB = 512


def failure_cause(log_path, code):
    """A plain sentence for a failure that lies outside the design and the test, or an empty string."""
    log_path = pathlib.Path(log_path)
    text = log_path.read_text(errors="replace") if log_path.exists() else ""
    free_mb = shutil.disk_usage(log_path.parent).free // 2**20
    causes = []
    if DISK_FULL.search(text):
        causes.append("the disk was full (No space left on device)")
    if free_mb < LOW_DISK_MB:
        causes.append(f"only {free_mb} MB are free on the disk that holds the logs")
    if code is not None and code < 0:
        causes.append(f"the test was killed by signal {-code}")
    elif KILLED.search(text):
        causes.append("a build or simulation process was killed, most often by the kernel for want of memory")
    return " and ".join(causes)


def note_cause(log_path, code):
    """Append the cause to the log, where the disk still allows, and return it."""
    cause = failure_cause(log_path, code)
    if cause:
        try:
            with open(log_path, "a") as log:
                log.write(f"\nThis run failed because {cause}.\n")
        except OSError:
            pass
    return cause
