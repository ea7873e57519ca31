#!/usr/bin/env python3
"""Writes galois encode and decode vectors that the top-level model check reads."""

import random
import sys

import galois
import numpy as np

FIELD_POLY = 0x4443
PARITY_BITS = 224
BEAT_W = 64
CHUNK_MSG_BITS = 8192
TRAILER_MSG_BITS = 1024
SEED = 20261220


def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0x82F63B78 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def bits_to_beats(bits):
    padded = list(bits) + [0] * (-len(bits) % BEAT_W)
    beats = []
    for first in range(0, len(padded), BEAT_W):
        value = 0
        for position in range(BEAT_W):
            value |= int(padded[first + position]) << position
        beats.append(value)
    return beats


def bits_to_bytes(bits):
    data = bytearray()
    for first in range(0, len(bits), 8):
        value = 0
        for position in range(8):
            value |= int(bits[first + position]) << position
        data.append(value)
    return bytes(data)


def write_beats(out, beats):
    for beat in beats:
        out.write(f"{beat:016x}\n")


def main():
    if len(sys.argv) != 2:
        raise SystemExit("usage: gen_model_vectors.py OUTPUT")
    rng = random.Random(SEED)
    field = galois.GF(2**14, irreducible_poly=FIELD_POLY)
    bch = galois.BCH(16383, 16383 - PARITY_BITS, extension_field=field)
    if bch.t != 16:
        raise SystemExit(f"galois gives t = {bch.t}, expected 16")
    generator = 0
    for coeff in bch.generator_poly.coeffs:
        generator = (generator << 1) | int(coeff)

    with open(sys.argv[1], "w") as out:
        out.write(f"G {generator:057x}\n")

        # Encode: edge messages, then random ones
        for kind, msg_bits in ((0, CHUNK_MSG_BITS), (1, TRAILER_MSG_BITS)):
            messages = [[0] * msg_bits, [1] * msg_bits]
            messages += [[rng.getrandbits(1) for _ in range(msg_bits)] for _ in range(4)]
            for message in messages:
                codeword = bch.encode(galois.GF2(np.array(message, dtype=int)))
                parity = [int(bit) for bit in codeword[msg_bits:]]
                out.write(f"E {kind} {msg_bits // BEAT_W}\n")
                write_beats(out, bits_to_beats(message))
                write_beats(out, bits_to_beats(parity))
                out.write(f"C {crc32c(bits_to_bytes(message)):08x}\n")

        # Decode: random errors up to and past t, and an erased trailer
        cases = []
        for kind, msg_bits in ((0, CHUNK_MSG_BITS), (1, TRAILER_MSG_BITS)):
            for errors in (0, 1, 2, 7, 15, 16, 16, 17, 20, 40):
                cases.append((kind, msg_bits, errors, False))
            cases.append((kind, msg_bits, 0, True))
        for kind, msg_bits, errors, erased in cases:
            length = msg_bits + PARITY_BITS
            if erased:
                received = [1] * length
            else:
                message = [rng.getrandbits(1) for _ in range(msg_bits)]
                received = [int(bit) for bit in bch.encode(galois.GF2(np.array(message, dtype=int)))]
                for position in rng.sample(range(length), errors):
                    received[position] ^= 1
            decoded, corrected = bch.decode(galois.GF2(np.array(received, dtype=int)), errors=True)
            status = 1 if corrected < 0 else 0
            out.write(f"D {kind} {status} {errors}\n")
            write_beats(out, bits_to_beats(received))
            write_beats(out, bits_to_beats([int(bit) for bit in decoded]))
        out.write("X\n")


if __name__ == "__main__":
    main()
