"""Test inputs written by the project."""
