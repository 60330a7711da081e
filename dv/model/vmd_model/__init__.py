"""Velletri-MUD reference model."""
