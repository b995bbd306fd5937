"""Reference model of the block."""
