import os
import subprocess


def make_env():
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


def read_c_files(path):
    files = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            text = raw.strip()
            if text and not text.startswith("#"):
                if not os.path.isfile(text):
                    raise FileNotFoundError(f"C file {text} listed in {path} does not exist")
                files.append(text)
    return files


def run_logged(command, log_path, timeout):
    """Run one simulation with its command line at the head of its log. Returns the exit
    code, or None when the wall-clock limit was reached."""
    with open(log_path, "w", encoding="utf-8") as log:
        log.write("# " + " ".join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                                    stdin=subprocess.DEVNULL, env=make_env(),
                                    timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode
