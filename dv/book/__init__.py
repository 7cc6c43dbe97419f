"""Reference model of the order-book builder."""
