# Build parameters from the file lists

import importlib.util
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def top_parameter(file_list, name):
    """Value of the one -G<name>=<value> line in a file list."""
    values = re.findall(rf"^\s*-G{name}=(\d+)\s*$", Path(file_list).read_text(), re.M)
    if len(values) != 1:
        sys.exit(f"{file_list} sets {name} {len(values)} times, expected once")
    return int(values[0])


def small_build_parameter(name, unit_files):
    """A parameter of the small build, which the unit's own file list must pass on unchanged."""
    value = top_parameter(ROOT / "rtl" / "dln_small.f", name)
    passed = top_parameter(unit_files, name)
    if passed != value:
        sys.exit(f"{unit_files} builds {name}={passed}, the small build has {value}")
    print(f"prep: {name}={value} from rtl/dln_small.f")
    return value


def load_script(path, name):
    """Import a script by its path, to reuse a unit test's own model."""
    spec = importlib.util.spec_from_file_location(name, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module
