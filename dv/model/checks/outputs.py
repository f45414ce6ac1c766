# Readers for the testbench's act_* files

from pathlib import Path


class CheckError(Exception):
    pass


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def read_lines(case_dir, name):
    path = Path(case_dir) / name
    if not path.exists():
        raise CheckError(f"{path} is missing, so the check cannot run")
    return [line.split() for line in path.read_text().splitlines() if line.strip()]


def decode_record(words):
    beat0, beat1, beat2, beat3 = (int(word, 16) for word in words)
    return dict(
        hop=beat0 & 0xFFFFFFFF, slot=(beat0 >> 32) & 0xF, generation=(beat0 >> 36) & 0xFF,
        state=(beat0 >> 44) & 0x7, live=(beat0 >> 47) & 1, valid=(beat0 >> 48) & 1,
        below_floor=(beat0 >> 49) & 1, alarm_entered=(beat0 >> 50) & 1,
        candidate_entered=(beat0 >> 51) & 1, late=(beat0 >> 52) & 1,
        manual=(beat0 >> 53) & 1, range_start=(beat0 >> 56) & 0xFF,
        total=beat1 & 0xFFFF, band0=(beat1 >> 16) & 0xFFFF, band1=(beat1 >> 32) & 0xFFFF,
        scale=signed(beat1 >> 48, 7), gaps=(beat1 >> 56) & 0xFF,
        c16=signed(beat2, 12), d16=(beat2 >> 16) & 0xFFFF, env10=signed(beat2 >> 32, 8),
        env90=signed(beat2 >> 40, 8), swing=(beat2 >> 48) & 0x7F,
        angle=signed(beat2 >> 56, 4), span=(beat2 >> 60) & 0xF,
        counter=beat3 & 0xFFF, clip=(beat3 >> 12) & 0xF,
    )


def records(case_dir):
    """Every streamed record in order, with a run index that rises when hop numbers restart."""
    result = []
    run = 0
    last_hop = None
    for words in read_lines(case_dir, "act_records.txt"):
        record = decode_record(words)
        if last_hop is not None and record["hop"] < last_hop:
            run += 1
        last_hop = record["hop"]
        record["run"] = run
        result.append(record)
    return result


def ring(case_dir):
    """{(hop, sample): [(gap, re, im) per slot]} from the ring dump."""
    result = {}
    for words in read_lines(case_dir, "act_ring.txt"):
        values = []
        for word in words[2:]:
            value = int(word, 16)
            values.append(((value >> 48) & 1, signed(value, 24), signed(value >> 24, 24)))
        result[(int(words[0]), int(words[1]))] = values
    return result


def channel_vectors(case_dir, bins):
    """{(hop, sample, tx): {(channel, bin): complex}} from the channel-vector dump."""
    result = {}
    for words in read_lines(case_dir, "act_cv.txt"):
        hop, sample, tx = int(words[0]), int(words[1]), int(words[2])
        vector = {}
        for index, word in enumerate(words[3:]):
            if word.startswith("-"):
                continue
            value = int(word, 16)
            channel = 4 * tx + index // bins
            vector[(channel, index % bins)] = complex(signed(value, 24), signed(value >> 24, 24))
        result[(hop, sample, tx)] = vector
    return result
