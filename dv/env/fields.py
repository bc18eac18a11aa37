# Packed struct fields


def width(fields):
    return sum(size if isinstance(size, int) else width(size) for _, size in fields)


# A width that is itself a layout stands for a nested struct, whose value can be a dict or a
# packed word. Fields go most significant first.
def pack(fields, values):
    word = 0
    for name, size in fields:
        value = values.get(name, 0)
        if not isinstance(size, int):
            value = pack(size, value) if isinstance(value, dict) else value
            size = width(size)
        word = (word << size) | (int(value) & ((1 << size) - 1))
    return word


def unpack(fields, word):
    values = {}
    position = width(fields)
    for name, size in fields:
        bits = size if isinstance(size, int) else width(size)
        position -= bits
        value = (word >> position) & ((1 << bits) - 1)
        values[name] = value if isinstance(size, int) else unpack(size, value)
    return values
