"""Longest-prefix match by linear search over a prefix list."""

KEY_BITS = {4: 32, 6: 64}


def key_of(family, address):
    """Bits of an address that a lookup compares: IPv4 all 32, IPv6 the top 64."""
    if family == 4:
        return address & 0xFFFFFFFF
    return address >> 64


def longest_match(prefixes, family, address):
    """Return the route of the longest prefix covering the address, or None.

    prefixes holds (family, value, length, route) with value left-aligned in
    the family's key bits (IPv6 prefixes give their top 64 bits).
    """
    bits = KEY_BITS[family]
    key = key_of(family, address)
    best_length = -1
    best_route = None
    for prefix_family, value, length, route in prefixes:
        if prefix_family != family:
            continue
        shift = bits - length
        if (key >> shift) == (value >> shift) and length > best_length:
            best_length = length
            best_route = route
    return best_route
