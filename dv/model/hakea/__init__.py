"""Transaction-level reference model of Hakea-RSP."""
