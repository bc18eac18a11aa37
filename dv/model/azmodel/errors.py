# Sticky error status

ERR_DUMP_LOST = 4
ERR_DUMP_COPY_LOST = 5


def next_status(status, set_bits, clear_bits=0):
    """ERR_STATUS after one cycle, and the bits that rose from 0 to 1 in it.

    A bit set in the cycle of its W1C clear stays set and does not rise.
    """
    return (status & ~clear_bits) | set_bits, set_bits & ~status
