from .codes import Code, load, load_code, RATES, FAMILIES, NUM_COLS

__all__ = ["Code", "load", "load_code", "RATES", "FAMILIES", "NUM_COLS"]
