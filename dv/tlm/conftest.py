import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "stim"))

# make exports the units of the top-level build, which would change the stimulus of the
# self-tests, so they start without them and a test that needs a unit sets it itself.
os.environ.pop("HFH_FEATURES", None)
