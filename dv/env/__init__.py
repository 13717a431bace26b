"""Top-level verification environment of Butterfly-DMC.

Import with dv/ on sys.path, for example ``from env import params``.
"""
