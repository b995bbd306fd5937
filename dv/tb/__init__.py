"""Shared testbench helpers."""
