"""Initial content of the device, which the device model and the reference model both use.

A piece that was never written reads as a hash of its channel-local address, so a read that
returns the wrong piece or stale data is told apart from one that returns the right piece.
"""

import hashlib

PIECE_BYTES = 64
_KEY = b"ydm-initial"


def initial_piece(channel, bank, row, col):
    """64 bytes of the unwritten piece at (bank, row, col) of a channel."""
    address = (((channel * 16 + bank) << 18 | row) << 6) | col
    return hashlib.blake2b(address.to_bytes(8, "little"), digest_size=PIECE_BYTES,
                           key=_KEY).digest()


def initial_piece_at(addr, address_map):
    """Initial content of the piece holding byte address `addr`, under `address_map`."""
    channel, bank, row, col = address_map.to_device(addr)
    return initial_piece(channel, bank, row, col)
