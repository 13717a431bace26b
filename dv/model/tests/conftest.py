"""Import paths for the model tests."""

import os
import sys

DV = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
for path in (DV, os.path.join(DV, "model")):
    if path not in sys.path:
        sys.path.insert(0, path)
