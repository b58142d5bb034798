from . import (blockfloat, channels, constellation, demapper, descriptor, formats, gram, ingest,
               inv_post, inverter, ldl, linear_det, packet, priors, recip, record, soft_sym, state, theory)

__all__ = ["blockfloat", "channels", "constellation", "demapper", "descriptor", "formats", "gram",
           "ingest", "inv_post", "inverter", "ldl", "linear_det", "packet", "priors", "recip",
           "record", "soft_sym", "state", "theory"]
