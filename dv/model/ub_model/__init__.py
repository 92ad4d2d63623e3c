from . import ddc, ctrl, pll, synth

__all__ = ["ddc", "ctrl", "pll", "synth"]
