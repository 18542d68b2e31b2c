"""Synthetic corpus data from fixed seeds."""

import bisect

MASK64 = (1 << 64) - 1

# Distances that reach into every distance code the 16 KiB window can produce
SWEEP_DISTANCES = (1, 2, 3, 4, 5, 7, 9, 13, 17, 25, 33, 49, 65, 97, 129, 193, 257, 385,
                   513, 769, 1025, 1537, 2049, 3073, 4097, 6145, 8193, 12289, 16383, 16384)


class SplitMix:
    """Small PRNG whose output does not depend on the Python version."""

    def __init__(self, seed):
        self.state = seed & MASK64

    def next64(self):
        self.state = (self.state + 0x9E3779B97F4A7C15) & MASK64
        z = self.state
        z = ((z ^ (z >> 30)) * 0xBF58476D1CE4E5B9) & MASK64
        z = ((z ^ (z >> 27)) * 0x94D049BB133111EB) & MASK64
        return z ^ (z >> 31)

    def below(self, bound):
        return self.next64() % bound

    def span(self, low, high):
        return low + self.below(high - low + 1)

    def unit(self):
        return (self.next64() >> 11) / float(1 << 53)

    def take(self, count):
        return bytes(self.next64() & 0xFF for _ in range(count))


def random_bytes(seed, size):
    return SplitMix(seed).take(size)


def runs(seed, size):
    rng = SplitMix(seed)
    out = bytearray()
    while len(out) < size:
        # Mostly short runs with an occasional long one
        length = rng.span(1, 12) if rng.below(8) else rng.span(13, 400)
        out += bytes([rng.below(256)]) * length
    return bytes(out[:size])


def skewed_no_repeats(seed, size):
    rng = SplitMix(seed)

    # Build a Zipf-like table over a shuffled byte order
    order = list(range(256))
    for i in range(255, 0, -1):
        j = rng.below(i + 1)
        order[i], order[j] = order[j], order[i]
    weights = [1.0 / (k + 1) ** 1.3 for k in range(256)]
    cumulative = []
    total = 0.0
    for weight in weights:
        total += weight
        cumulative.append(total)

    # Draw bytes, refusing any 3-byte sequence seen before so no match can exist
    seen = set()
    out = bytearray(rng.take(2))
    while len(out) < size:
        prefix = (out[-2] << 8) | out[-1]
        chosen = None
        for _ in range(24):
            value = order[bisect.bisect_left(cumulative, rng.unit() * total)]
            if (prefix << 8) | value not in seen:
                chosen = value
                break
        if chosen is None:
            start = rng.below(256)
            for step in range(256):
                value = (start + step) & 0xFF
                if (prefix << 8) | value not in seen:
                    chosen = value
                    break
        if chosen is None:
            raise RuntimeError("skewed data ran out of fresh 3-byte sequences")
        seen.add((prefix << 8) | chosen)
        out.append(chosen)
    return bytes(out)


def short_matches(seed, size):
    rng = SplitMix(seed)
    words = [rng.take(rng.span(3, 6)) for _ in range(1500)]
    out = bytearray()
    while len(out) < size:
        out += words[rng.below(len(words))]
        if rng.below(3) == 0:
            out.append(rng.below(256))
    return bytes(out[:size])


def dense_matches(seed, size, words=16):
    rng = SplitMix(seed)
    dictionary = [rng.take(3) for _ in range(words)]
    out = bytearray()
    while len(out) < size:
        out += dictionary[rng.below(words)]
    return bytes(out[:size])


def hash_bank_row(word):
    m = (int.from_bytes(word, "little") * 0x9E3779B1) & 0xFFFFFFFF
    return m >> 28, (m >> 18) & 0x3FF


def token_cut_words(seed, size, words=96):
    """4-byte words chosen so that nearly every word is a 4-byte match.

    Every word has its own first byte, and no pair of neighbouring words repeats within the
    window, so each match stops after exactly 4 bytes and no later lane finds a longer one.
    The word in lanes 4 to 7 of a group is chosen so that its hash bank is not claimed first by
    lanes 0 to 3 with another row. A 64 KiB block then holds about 16,384 matches, which reaches
    the block cut on the match count.
    """
    rng = SplitMix(seed)
    firsts = list(range(256))
    for i in range(255, 0, -1):
        j = rng.below(i + 1)
        firsts[i], firsts[j] = firsts[j], firsts[i]
    dictionary = [bytes([firsts[k]]) + rng.take(3) for k in range(words)]
    last_use = {}
    out = bytearray(dictionary[0])
    previous = 0
    count = 1
    while len(out) < size:
        lane_four = len(out) % 8 == 4
        options = []
        for k in range(words):
            if k == previous or count - last_use.get((previous, k), -10**9) < 4200:
                continue
            if lane_four:
                tail = bytes(out[-4:]) + dictionary[k]
                bank, row = hash_bank_row(dictionary[k])
                claims = {}
                for lane in range(4):
                    lane_bank, lane_row = hash_bank_row(tail[lane:lane + 4])
                    claims.setdefault(lane_bank, lane_row)
                if claims.get(bank, row) != row:
                    continue
            options.append(k)
        if not options:
            raise RuntimeError("token cut data ran out of word choices")
        chosen = options[rng.below(len(options))]
        last_use[(previous, chosen)] = count
        out += dictionary[chosen]
        previous = chosen
        count += 1
    return bytes(out[:size])


def length_sweep(seed, size):
    rng = SplitMix(seed)
    out = bytearray(rng.take(16384))
    step = 0
    while len(out) < size:
        length = 3 + step % 256
        distance = SWEEP_DISTANCES[step % len(SWEEP_DISTANCES)]
        start = len(out) - distance
        for k in range(length):
            out.append(out[start + k])
        out += rng.take(rng.span(1, 4))
        step += 1
    return bytes(out[:size])


def fibonacci_counts(seed, symbols=22):
    rng = SplitMix(seed)

    # Give byte k a Fibonacci count and every other byte a count of one
    counts = [1] * 256
    previous, current = 1, 1
    for k in range(symbols):
        counts[k] = previous
        previous, current = current, previous + current
    pool = bytearray()
    for value, count in enumerate(counts):
        pool += bytes([value]) * count

    # Shuffle the pool
    for i in range(len(pool) - 1, 0, -1):
        j = rng.below(i + 1)
        pool[i], pool[j] = pool[j], pool[i]
    return bytes(pool)


def repeat_at_64k(seed):
    half = random_bytes(seed, 65536)
    return half + half


def periodic(seed, period, size):
    unit = random_bytes(seed, period)
    return (unit * (size // period + 1))[:size]


def all_items():
    """Return (name, data) pairs in a fixed order."""
    return [
        ("syn_empty", b""),
        ("syn_one_byte", b"A"),
        ("syn_random_4k", random_bytes(101, 4096)),
        ("syn_random_64k", random_bytes(102, 65536)),
        ("syn_random_100k", random_bytes(103, 100000)),
        ("syn_runs_64k", runs(201, 65536)),
        ("syn_skewed_32k", skewed_no_repeats(301, 32768)),
        ("syn_short_match_64k", short_matches(401, 65536)),
        ("syn_length_sweep_64k", length_sweep(501, 65536)),
        ("syn_dense_matches_128k", dense_matches(511, 131072)),
        ("syn_token_cut_128k", token_cut_words(521, 131072)),
        ("syn_fibonacci", fibonacci_counts(601)),
        ("syn_period7_16k", periodic(701, 7, 16384)),
        ("syn_repeat_64k_128k", repeat_at_64k(801)),
    ]
