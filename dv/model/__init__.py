"""Reference model of the implied price engine."""
