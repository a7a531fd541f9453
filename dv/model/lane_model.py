"""Bit-exact model of one detection lane: sorted QR, K-best search and soft output."""

from model import kbest_model, soft_model


def lane_tile(h, y, layers, mod, scale, nrec, erase, alternative_columns=kbest_model.ALT_COLUMNS, third_lane=True,
              prior=None):
    """Four lists of 32 internal LLRs (index l*8+b), one per vector of the tile.

    h and y are passed to the QR model unchanged (complex integer codes, H as
    4 receive antennas x 4 layers, y as 4 vectors x 4 antennas). scale and nrec
    are the descriptor codes. alternative_columns limits the last-level
    alternatives to those columns and third_lane=False leaves the third candidate
    lane empty, for comparisons against the search without them. prior is a
    replay tile's model.prior_model.TilePrior, whose LLRs come out extrinsic, and
    None for a live tile.
    """
    from model import qr_real_model

    r, z, perm = qr_real_model.qr_tile(h, y, layers, mod)
    out = []
    for v in range(4):
        search = internal = None
        if prior is not None:
            search, internal = prior.vector(v, r, perm, layers, mod)
        cands = kbest_model.kbest_vector(r, z[v], layers, mod, alternative_columns, third_lane, search)
        out.append(soft_model.soft_vector(cands, layers, mod, scale, nrec, erase, perm, internal))
    return out
