"""Wakes a monitor once per transfer that a harness counts (counter plus payload copy)."""


async def watch_counter(counter, handler):
    """Call handler() once per increment of a harness transfer counter. The counter's change
    to 0 at reset (from its random initial value) is no transfer; an increment by more than one
    between two wake-ups would be a lost transfer and fails."""
    last = None
    while True:
        await counter.value_change
        if not counter.value.is_resolvable:
            continue
        value = int(counter.value)
        if value == 0 or last is None:
            last = value
            continue
        if value != last + 1:
            raise AssertionError(f"{counter._name}: {value - last} transfers in one step")
        last = value
        handler()
