"""Where a band stream began within a block of played samples, from the start tag.

The band's first input sample x[0] has port count start_tag - (D - 1); the port count of the
block's first valid sample is the number of valid samples played on the port before the block.
The difference is how many of the block's samples went by between the enable and the start of
the stream; the expected words are the model's for the block from that sample on."""

MAX_START_OFFSET = 64  # samples between the band enable and the start of its stream


def stream_offset(start_tag: int, decim: int, played_before: int) -> int:
    offset = start_tag - (decim - 1) - played_before
    if not 0 <= offset <= MAX_START_OFFSET:
        raise AssertionError(f"band stream started {offset} samples into the block (start tag "
                             f"{start_tag}, D = {decim}, {played_before} samples before)")
    return offset
