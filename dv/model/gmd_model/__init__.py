from . import channels, constellation, formats, record, theory

__all__ = ["channels", "constellation", "formats", "record", "theory"]
