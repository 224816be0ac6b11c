"""Transaction-level reference model of Ashland-BDT."""
