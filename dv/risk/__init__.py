"""Testbench and reference model of the pre-trade risk gate."""
