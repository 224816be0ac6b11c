"""Transaction-level reference model of the Ashland-BDT track trigger."""

from .core import combine, fit, match, select, superstrips  # noqa: F401
