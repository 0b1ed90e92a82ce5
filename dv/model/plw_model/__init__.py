"""Plaster-WUS transaction-level reference model.

Submodules: config, polar, decoder, candidates, fetch, scramble, block, stats.
"""
