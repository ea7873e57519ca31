#!/usr/bin/env python3
"""Writes the galois-based BCH vectors that the encoder and decoder testbenches read."""

import argparse
import itertools
import math
import multiprocessing
import os
import sys

import numpy as np

galois = None

PAGE_MAGIC = 0x504C5053
CHUNKS = 16
CHUNK_BEATS = 128
PAYLOAD_BEATS = 2048
SLOT_BEATS = 512
PAGE_BEATS = 2132

KIND_CORRECT = 0
KIND_GALOIS_DECODED = 1
KIND_GALOIS_FAILED = 2

CLASS_RANDOM = 0
CLASS_PARITY = 1
CLASS_EDGE = 2
CLASS_MESSAGE = 3
CLASS_PAD = 4
CLASS_EXHAUSTIVE = 5

ACCURACY_BER = 1.3e-3
ACCURACY_CHUNKS = 2000
ACCURACY_POOL = 64
DECODE_WORKERS = 4


class CodeConfig:
    def __init__(self, name, m, t, field_poly, parity_bits, beat_w, long_bits, short_bits):
        self.name = name
        self.m = m
        self.t = t
        self.field_poly = field_poly
        self.parity_bits = parity_bits
        self.beat_w = beat_w
        self.long_bits = long_bits
        self.short_bits = short_bits
        self.field = galois.GF(2**m, irreducible_poly=field_poly)
        full_n = 2**m - 1
        self.bch = galois.BCH(full_n, full_n - parity_bits, extension_field=self.field)
        if self.bch.t != t:
            raise SystemExit(f"{name}: galois gives t = {self.bch.t}, expected {t}")
        self.generator = poly_to_int(self.bch.generator_poly)
        if self.generator.bit_length() - 1 != parity_bits:
            raise SystemExit(f"{name}: generator degree is not {parity_bits}")

    def msg_bits(self, short):
        return self.short_bits if short else self.long_bits

    def cw_bits(self, short):
        return self.msg_bits(short) + self.parity_bits

    def cw_beats(self, short):
        return -(-self.cw_bits(short) // self.beat_w)

    def encode(self, messages):
        return np.asarray(self.bch.encode(galois.GF2(messages)), dtype=np.uint8)

    def decode(self, received):
        messages, errors = self.bch.decode(galois.GF2(received), errors=True)
        return np.asarray(messages, dtype=np.uint8), np.asarray(errors, dtype=np.int64)


# CRC-32C, reflected, table driven
def crc_table():
    table = []
    for byte in range(256):
        value = byte
        for _ in range(8):
            value = (value >> 1) ^ (0x82F63B78 if value & 1 else 0)
        table.append(value)
    return table


CRC_TABLE = crc_table()


def crc32c(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc = CRC_TABLE[(crc ^ byte) & 0xFF] ^ (crc >> 8)
    return crc ^ 0xFFFFFFFF


# Bit and beat helpers
def poly_to_int(poly):
    value = 0
    for coeff in poly.coeffs:
        value = (value << 1) | int(coeff)
    return value


def bits_to_beats(bits, beat_w):
    padded = np.zeros(-(-len(bits) // beat_w) * beat_w, dtype=np.uint8)
    padded[: len(bits)] = bits
    rows = np.packbits(padded.reshape(-1, beat_w), axis=1, bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in rows]


def words_to_bytes(words):
    return b"".join(word.to_bytes(8, "little") for word in words)


def bytes_to_bits(data):
    return np.unpackbits(np.frombuffer(data, dtype=np.uint8), bitorder="little")


def hex_line(value, beat_w):
    return f"{value:0{beat_w // 4}x}"


# Long division by g(x) on Python integers, kept apart from galois to check
# its bit order: element 0 of a galois codeword is the x^(n-1) coefficient.
def reference_parity(message_bits, generator, parity_bits):
    value = 0
    for bit in message_bits:
        value = (value << 1) | int(bit)
    value <<= parity_bits
    for index in range(value.bit_length() - 1, parity_bits - 1, -1):
        if (value >> index) & 1:
            value ^= generator << (index - parity_bits)
    return np.array([(value >> (parity_bits - 1 - j)) & 1 for j in range(parity_bits)], dtype=np.uint8)


def check_encoder(code, rng):
    for short in (False, True):
        messages = rng.integers(0, 2, (2, code.msg_bits(short)), dtype=np.uint8)
        codewords = code.encode(messages)
        for message, codeword in zip(messages, codewords):
            if not np.array_equal(codeword[: len(message)], message):
                raise SystemExit(f"{code.name}: galois codeword is not systematic")
            parity = reference_parity(message, code.generator, code.parity_bits)
            if not np.array_equal(codeword[len(message) :], parity):
                raise SystemExit(f"{code.name}: galois parity differs from long division")


_decoder = None


def decode_rows(rows):
    return _decoder.decode(rows)


def decode_parallel(code, rows):
    global _decoder
    _decoder = code
    # Decode one word here first so the forked workers inherit the JIT code.
    code.decode(rows[:1])
    blocks = np.array_split(rows, min(DECODE_WORKERS, len(rows)))
    context = multiprocessing.get_context("fork")
    with context.Pool(len(blocks)) as pool:
        results = pool.map(decode_rows, blocks)
    return np.concatenate([result[0] for result in results]), np.concatenate([result[1] for result in results])


# Encoder pages
def random_bits(rng, width):
    return int.from_bytes(rng.bytes(8), "little") & ((1 << width) - 1)


def random_header(rng):
    slot_valid = random_bits(rng, 4)
    header = {
        "generation": random_bits(rng, 32),
        "seq": random_bits(rng, 12),
        "ptype": int(rng.integers(1, 5)),
        "slot_valid": slot_valid,
        "offset": random_bits(rng, 32),
        "valid_len": random_bits(rng, 32),
        "slots": [],
    }
    # fields of slots that are not valid stay zero
    for slot in range(4):
        if (slot_valid >> slot) & 1:
            header["slots"].append((random_bits(rng, 64), random_bits(rng, 13), random_bits(rng, 32)))
        else:
            header["slots"].append((0, 0, 0))
    return header


def zero_header():
    fields = ("generation", "seq", "ptype", "slot_valid", "offset", "valid_len")
    header = {field: 0 for field in fields}
    header["slots"] = [(0, 0, 0)] * 4
    return header


def full_header():
    return {
        "generation": 2**32 - 1,
        "seq": 2**12 - 1,
        "ptype": 255,
        "slot_valid": 15,
        "offset": 2**32 - 1,
        "valid_len": 2**32 - 1,
        "slots": [(2**64 - 1, 2**13 - 1, 2**32 - 1)] * 4,
    }


def header_words(header, poison, payload_crc):
    words = [
        PAGE_MAGIC | (header["generation"] << 32),
        header["seq"] | (header["ptype"] << 16) | (header["slot_valid"] << 24) | (poison << 28),
        header["offset"] | (header["valid_len"] << 32),
    ]
    for host_tag, entry, stamp in header["slots"]:
        words.append(host_tag)
        words.append(entry | (stamp << 32))
    words += [0, 0, 0, 0]
    header_crc = crc32c(words_to_bytes(words))
    words.append(header_crc | (payload_crc << 32))
    return words


def encode_page(code, payload, header, poison_beats):
    payload_bytes = words_to_bytes(payload)
    payload_crc = crc32c(payload_bytes)
    poison = 0
    for beat in poison_beats:
        poison |= 1 << (beat // SLOT_BEATS)

    chunk_bits = bytes_to_bits(payload_bytes).reshape(CHUNKS, code.long_bits)
    chunk_codewords = code.encode(chunk_bits)
    words = header_words(header, poison, payload_crc)
    trailer_bits = bytes_to_bits(words_to_bytes(words))
    trailer_codeword = code.encode(trailer_bits[np.newaxis, :])[0]

    beats = []
    for chunk in range(CHUNKS):
        beats += payload[chunk * CHUNK_BEATS : (chunk + 1) * CHUNK_BEATS]
        beats += bits_to_beats(chunk_codewords[chunk][code.long_bits :], 64)
    beats += words
    beats += bits_to_beats(trailer_codeword[code.short_bits :], 64)
    assert len(beats) == PAGE_BEATS
    return beats, payload_crc, poison


def random_payload(rng):
    return [random_bits(rng, 64) for _ in range(PAYLOAD_BEATS)]


def single_bit_payload(bit_per_chunk):
    payload = [0] * PAYLOAD_BEATS
    for chunk, bit in enumerate(bit_per_chunk):
        beat = chunk * CHUNK_BEATS + bit // 64
        payload[beat] |= 1 << (bit % 64)
    return payload


def write_encoder_pages(code, rng, path):
    pages = []
    pages.append(("random", random_payload(rng), random_header(rng), []))
    pages.append(("all zero", [0] * PAYLOAD_BEATS, zero_header(), []))
    pages.append(("all one", [2**64 - 1] * PAYLOAD_BEATS, full_header(), []))
    fixed_bits = [0, 1, 63, 64, 4095, 4096, 8127, 8128, 8190, 8191]
    random_positions = [int(bit) for bit in rng.integers(0, 8192, 22)]
    pages.append(("single bit", single_bit_payload(fixed_bits + random_positions[:6]), random_header(rng), []))
    pages.append(("single bit", single_bit_payload(random_positions[6:]), random_header(rng), []))
    pages.append(("poison first beat", random_payload(rng), random_header(rng), [0]))
    pages.append(("poison slot edges", random_payload(rng), random_header(rng), [511, 512 + 255, 2047]))
    pages.append(("poison whole slot", random_payload(rng), random_header(rng), list(range(1024, 1536))))
    scattered = [int(beat) for beat in rng.integers(0, 2048, 40)]
    pages.append(("poison scattered", random_payload(rng), random_header(rng), scattered))
    for _ in range(3):
        pages.append(("random", random_payload(rng), random_header(rng), []))

    with open(path, "w") as out:
        out.write(f"{len(pages)}\n")
        for name, payload, header, poison_beats in pages:
            beats, payload_crc, poison = encode_page(code, payload, header, poison_beats)
            fields = ("generation", "seq", "ptype", "slot_valid", "offset", "valid_len")
            out.write(" ".join(f"{header[field]:x}" for field in fields) + "\n")
            for host_tag, entry, stamp in header["slots"]:
                out.write(f"{host_tag:x} {entry:x} {stamp:x}\n")
            poison_list = sorted(set(poison_beats))
            out.write(f"{len(poison_list)}" + "".join(f" {beat}" for beat in poison_list) + "\n")
            out.write(f"{payload_crc:08x} {poison:x}\n")
            for value in payload:
                out.write(hex_line(value, 64) + "\n")
            for value in beats:
                out.write(hex_line(value, 64) + "\n")
    return len(pages)


# Decoder records
def pick_positions(rng, weight, region_class, code, short):
    msg_bits = code.msg_bits(short)
    cw_bits = code.cw_bits(short)
    if region_class == CLASS_PARITY:
        return rng.choice(np.arange(msg_bits, cw_bits), weight, replace=False)
    if region_class == CLASS_MESSAGE:
        return rng.choice(msg_bits, weight, replace=False)
    if region_class == CLASS_EDGE:
        edges = [0, cw_bits - 1, msg_bits - 1, msg_bits]
        chosen = edges[:weight]
        rest = np.setdiff1d(np.arange(cw_bits), chosen)
        return np.concatenate([np.array(chosen, dtype=np.int64), rng.choice(rest, weight - len(chosen), replace=False)])
    return rng.choice(cw_bits, weight, replace=False)


def make_record(code, short, message, codeword, positions, region_class, rng):
    received = codeword.copy()
    received[np.asarray(positions, dtype=np.int64)] ^= 1
    padded = np.zeros(code.cw_beats(short) * code.beat_w, dtype=np.uint8)
    padded[: len(received)] = received
    if region_class == CLASS_PAD:
        padded[len(received) :] = rng.integers(0, 2, len(padded) - len(received), dtype=np.uint8)
        if not padded[len(received) :].any():
            padded[-1] = 1
    return {
        "short": int(short),
        "weight": len(positions),
        "kind": KIND_CORRECT,
        "nerr": len(positions),
        "class": region_class,
        "message": message,
        "received": received,
        "stream": padded,
        "expected": message,
    }


def decoder_records(code, rng, plan, above_plan, check_every):
    records = []
    for short, weights, classes in plan:
        for weight in weights:
            for region_class in classes:
                if region_class == CLASS_PARITY and weight > code.parity_bits:
                    continue
                message = rng.integers(0, 2, code.msg_bits(short), dtype=np.uint8)
                codeword = code.encode(message[np.newaxis, :])[0]
                positions = pick_positions(rng, weight, region_class, code, short)
                records.append(make_record(code, short, message, codeword, positions, region_class, rng))

    for short, weights, count in above_plan:
        for weight in weights:
            for _ in range(count):
                message = rng.integers(0, 2, code.msg_bits(short), dtype=np.uint8)
                codeword = code.encode(message[np.newaxis, :])[0]
                positions = pick_positions(rng, weight, CLASS_RANDOM, code, short)
                records.append(make_record(code, short, message, codeword, positions, CLASS_RANDOM, rng))

    resolve_with_galois(code, records, check_every)
    return records


def resolve_with_galois(code, records, check_every):
    """Fills in galois's answer above t and checks a sample at or below t."""
    chosen = [index for index, record in enumerate(records) if record["weight"] > code.t]
    sample = [index for index, record in enumerate(records) if record["weight"] <= code.t]
    chosen += sample[::check_every]
    for short in (False, True):
        group = [index for index in chosen if records[index]["short"] == int(short)]
        if not group:
            continue
        rows = np.stack([records[index]["received"] for index in group])
        messages, errors = decode_parallel(code, rows)
        for index, message, error_count in zip(group, messages, errors):
            record = records[index]
            if record["weight"] <= code.t:
                if error_count != record["weight"] or not np.array_equal(message, record["message"]):
                    raise SystemExit(f"{code.name}: galois does not correct weight {record['weight']}")
            elif error_count < 0:
                record["kind"] = KIND_GALOIS_FAILED
                record["nerr"] = 0
                record["expected"] = record["received"][: code.msg_bits(short)]
            else:
                record["kind"] = KIND_GALOIS_DECODED
                record["nerr"] = int(error_count)
                record["expected"] = message


def write_decoder_records(code, records, path):
    with open(path, "w") as out:
        out.write(f"{len(records)}\n")
        for record in records:
            out.write(f"{record['short']} {record['weight']} {record['kind']} {record['nerr']} {record['class']}\n")
            for value in bits_to_beats(record["stream"], code.beat_w):
                out.write(hex_line(value, code.beat_w) + "\n")
            for value in bits_to_beats(record["expected"], code.beat_w):
                out.write(hex_line(value, code.beat_w) + "\n")


def write_generator(code, path):
    with open(path, "w") as out:
        out.write(f"{code.parity_bits}\n{code.generator:x}\n")


# Accuracy run. The error spacing Delta s = -(1/p) ln(u) and the binomial
# failure prediction follow "A Hardware Analysis of the Fundamental Iterative
# Algorithm for Decoding a (17,9) Binary BCH Code", Chapter III, sections
# "The Simulated System" and "The Results".
def binomial_term(n, j, p):
    log_choose = math.lgamma(n + 1) - math.lgamma(j + 1) - math.lgamma(n - j + 1)
    return math.exp(log_choose + j * math.log(p) + (n - j) * math.log1p(-p))


def binomial_tail(n, p, first):
    return 1.0 - sum(binomial_term(n, j, p) for j in range(first))


def binomial_interval(trials, probability, level=0.95):
    tail = (1.0 - level) / 2.0
    cumulative = 0.0
    low = None
    for count in range(trials + 1):
        cumulative += binomial_term(trials, count, probability)
        if low is None and cumulative >= tail:
            low = count
        if cumulative >= 1.0 - tail:
            return low, count
    return low, trials


def write_accuracy(code, rng, directory):
    n = code.cw_bits(False)
    messages = rng.integers(0, 2, (ACCURACY_POOL, code.long_bits), dtype=np.uint8)
    codewords = code.encode(messages)
    with open(os.path.join(directory, "acc_pool.txt"), "w") as out:
        out.write(f"{ACCURACY_POOL}\n")
        for codeword in codewords:
            for value in bits_to_beats(codeword, 64):
                out.write(hex_line(value, 64) + "\n")

    # Flooring the exponential gap makes every bit an error with probability
    # 1 - exp(-p), which is within 0.07 percent of p at this rate.
    total_bits = ACCURACY_CHUNKS * n
    positions = []
    position = -1
    while True:
        gap = -math.log(1.0 - rng.random()) / ACCURACY_BER
        position += 1 + int(gap)
        if position >= total_bits:
            break
        positions.append(position)

    per_chunk = [[] for _ in range(ACCURACY_CHUNKS)]
    for position in positions:
        per_chunk[position // n].append(position % n)
    over_t = sum(1 for chunk in per_chunk if len(chunk) > code.t)

    probability = binomial_tail(n, ACCURACY_BER, code.t + 1)
    low, high = binomial_interval(ACCURACY_CHUNKS, probability)
    with open(os.path.join(directory, "acc_chunks.txt"), "w") as out:
        out.write(f"{ACCURACY_CHUNKS} {low} {high} {over_t} {len(positions)}\n")
        out.write(f"{ACCURACY_BER:.6e} {probability:.6e} {ACCURACY_CHUNKS * probability:.3f}\n")
        for chunk in per_chunk:
            pool_index = int(rng.integers(0, ACCURACY_POOL))
            out.write(f"{pool_index} {len(chunk)}" + "".join(f" {bit}" for bit in chunk) + "\n")
    print(
        f"accuracy: p {ACCURACY_BER:.2e}, P(more than {code.t} errors in {n} bits) {probability:.4f}, "
        f"{ACCURACY_CHUNKS} chunks, predicted {ACCURACY_CHUNKS * probability:.1f} in [{low}, {high}], "
        f"injected {over_t} over t"
    )


# Builds
def write_product(directory):
    rng = np.random.default_rng(0x5053)
    code = CodeConfig("product", 14, 16, 0x4443, 224, 64, 8192, 1024)
    check_encoder(code, rng)
    write_generator(code, os.path.join(directory, "gen_poly_product.txt"))

    pages = write_encoder_pages(code, rng, os.path.join(directory, "enc_pages.txt"))

    every_class = [CLASS_RANDOM, CLASS_RANDOM, CLASS_RANDOM, CLASS_PARITY, CLASS_MESSAGE, CLASS_EDGE]
    plan = [
        (False, range(0, 17), every_class),
        (True, range(0, 17), [CLASS_RANDOM, CLASS_PARITY, CLASS_EDGE]),
        (False, [1, 9, 16], [CLASS_PAD]),
        (True, [2, 16], [CLASS_PAD]),
    ]
    above_plan = [(False, range(17, 25), 2), (True, range(17, 25), 1)]
    records = decoder_records(code, rng, plan, above_plan, check_every=40)
    rng.shuffle(records)
    write_decoder_records(code, records, os.path.join(directory, "dec_product.txt"))

    write_accuracy(code, rng, directory)
    print(f"product: {pages} encoder pages, {len(records)} decoder codewords")


def write_small(directory):
    rng = np.random.default_rng(0x4743)
    code = CodeConfig("gf6", 6, 2, 0x43, 12, 16, 48, 16)
    check_encoder(code, rng)
    write_generator(code, os.path.join(directory, "gen_poly_gf6.txt"))

    records = []
    for short in (False, True):
        bits = code.msg_bits(short)
        cw_bits = code.cw_bits(short)
        messages = [np.zeros(bits, dtype=np.uint8), np.ones(bits, dtype=np.uint8)]
        messages += [rng.integers(0, 2, bits, dtype=np.uint8) for _ in range(2)]
        for number, message in enumerate(messages):
            codeword = code.encode(message[np.newaxis, :])[0]
            for weight in range(code.t + 1):
                for positions in itertools.combinations(range(cw_bits), weight):
                    records.append(make_record(code, short, message, codeword, list(positions), CLASS_EXHAUSTIVE, rng))
            if short and number == 0:
                for positions in itertools.combinations(range(cw_bits), code.t + 1):
                    records.append(make_record(code, short, message, codeword, list(positions), CLASS_EXHAUSTIVE, rng))
                continue
            for weight, count in ((3, 300), (4, 50)):
                for _ in range(count):
                    positions = rng.choice(cw_bits, weight, replace=False)
                    records.append(make_record(code, short, message, codeword, positions, CLASS_RANDOM, rng))
        for weight in (1, 2):
            message = rng.integers(0, 2, bits, dtype=np.uint8)
            codeword = code.encode(message[np.newaxis, :])[0]
            positions = rng.choice(cw_bits, weight, replace=False)
            records.append(make_record(code, short, message, codeword, positions, CLASS_PAD, rng))

    resolve_with_galois(code, records, check_every=25)
    rng.shuffle(records)
    write_decoder_records(code, records, os.path.join(directory, "dec_gf6.txt"))
    above = [record for record in records if record["weight"] > code.t]
    print(
        f"gf6: {len(records)} decoder codewords, above t: {sum(r['kind'] == KIND_GALOIS_FAILED for r in above)} fail "
        f"and {sum(r['kind'] == KIND_GALOIS_DECODED for r in above)} decode in galois"
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("directory")
    args = parser.parse_args()
    os.makedirs(args.directory, exist_ok=True)

    # galois asks numba for an on-disk cache, so keep it in the build tree
    os.environ["NUMBA_CACHE_DIR"] = os.path.join(os.path.abspath(args.directory), "numba")
    global galois
    import galois
    done = os.path.join(args.directory, "done")
    if os.path.exists(done):
        os.remove(done)

    if crc32c(b"123456789") != 0xE3069283:
        raise SystemExit("CRC-32C check value is wrong")

    # The small field runs in its own process while the product field builds.
    context = multiprocessing.get_context("fork")
    small = context.Process(target=write_small, args=(args.directory,))
    small.start()
    write_product(args.directory)
    small.join()
    if small.exitcode != 0:
        raise SystemExit("gf6 vectors failed")

    with open(done, "w") as out:
        out.write("ok\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
