"""Transaction of the band write stream: one sample word written into a band buffer."""

import dataclasses


@dataclasses.dataclass
class BandWord:
    """band: band index; index: word number since the last band start (0 on the sos word);
    sos: first word after a band start; word: sbuf_word_t value; time_ps: when it was seen."""

    band: int
    index: int
    sos: bool
    word: int
    time_ps: int
