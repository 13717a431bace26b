"""Butterfly NoC reference model and bound calculator"""
