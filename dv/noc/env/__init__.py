"""Butterfly NoC verification environment"""
