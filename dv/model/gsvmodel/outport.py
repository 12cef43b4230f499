# =============================================================================
# outport.py : output port packing
# =============================================================================


def pack(beats, slots):
    """Packed beats from the demapper beats, as the port must send them.

    Each input beat is a dict with take (taken into the stream), syms (tag and
    superframe-end flag of its data slots in slot order), qpsk, cycle and, for
    a beat not taken, cause. A gap flushes a non-empty staging beat, and so
    does a taken beat of the other mode, whose symbols then start the next one.
    """
    out = []
    stage = []
    gap = True
    qpsk = 0
    for beat in beats:
        if not beat["take"]:
            if stage:
                out.append(dict(syms=stage, disc=gap, qpsk=qpsk, cycles=[c for _, _, c in stage],
                                flush=True, cause=beat["cause"]))
            stage = []
            gap = True
            continue
        if stage and beat["qpsk"] != qpsk:
            out.append(dict(syms=stage, disc=gap, qpsk=qpsk, cycles=[c for _, _, c in stage],
                            flush=True, cause="mode"))
            gap = False
            stage = []
        qpsk = beat["qpsk"]
        for tag, last in beat["syms"]:
            stage.append((tag, last, beat["cycle"]))
            if len(stage) == slots:
                out.append(dict(syms=stage, disc=gap, qpsk=qpsk, cycles=[c for _, _, c in stage],
                                flush=False, cause=""))
                gap = False
                stage = []
    return out
