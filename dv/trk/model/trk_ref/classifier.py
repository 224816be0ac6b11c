"""Parts of the classifier's reference model that the track trigger shares."""

import pathlib
import sys

CLASSIFIER_MODEL = pathlib.Path(__file__).resolve().parents[3] / "model"
if str(CLASSIFIER_MODEL) not in sys.path:
    sys.path.append(str(CLASSIFIER_MODEL))

from ashl_ref import crc, regmap, secded, system  # noqa: E402,F401
