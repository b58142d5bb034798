import sys
from pathlib import Path

# The model package sits beside its tests, one level below the dv/ entry on pythonpath.
sys.path.insert(0, str(Path(__file__).resolve().parent))
