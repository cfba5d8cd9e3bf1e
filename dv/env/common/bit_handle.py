"""Read-only view of one field of a harness vector, with the value attribute of a cocotb
handle; monitors wait on the whole vector (handle) for changes of the field."""


class BitHandle:
    def __init__(self, handle, lsb: int, width: int):
        self.handle = handle
        self.lsb = lsb
        self.width = width

    @property
    def value(self):
        return (int(self.handle.value) >> self.lsb) & ((1 << self.width) - 1)
