from dataclasses import dataclass


@dataclass(frozen=True)
class Profile:
    name: str
    session_offset: int
    session_width: int
    seq_offset: int
    seq_width: int
    seq_little: bool
    count_offset: int
    count_width: int
    count_little: bool
    first_message: int
    length_width: int
    length_little: bool
    length_inclusive: bool
    eos_value: int
    eos_enable: bool

    # REGISTER IMAGES
    def registers(self):
        return {
            "PROF_SESSION": self.session_offset | self.session_width << 8,
            "PROF_SEQ": self.seq_offset | self.seq_width << 8 | self.seq_little << 16,
            "PROF_COUNT": self.count_offset | self.count_width << 8 | self.count_little << 16,
            "PROF_MSG": (self.first_message | self.length_width << 8
                         | self.length_little << 16 | self.length_inclusive << 17),
            "PROF_EOS": self.eos_value | self.eos_enable << 16,
        }

    def to_json(self):
        return dict(self.__dict__)

    @property
    def seq_modulus(self):
        return 1 << (8 * self.seq_width)

    @property
    def max_count(self):
        limit = (1 << (8 * self.count_width)) - 1 if self.count_width else 1
        if self.eos_enable and self.count_width:
            limit = min(limit, self.eos_value - 1) if self.eos_value else limit
        return min(limit, self.seq_modulus // 2 - 1)

    @property
    def max_body(self):
        field = (1 << (8 * self.length_width)) - 1
        return field - self.length_width if self.length_inclusive else field


PROFILES = {
    "mold64": Profile("mold64", 0, 10, 10, 8, False, 18, 2, False, 20, 2, False, False,
                      0xFFFF, True),
    "le32": Profile("le32", 0, 0, 0, 4, True, 4, 1, True, 8, 2, True, True, 0xFF, True),
    "short8": Profile("short8", 0, 4, 4, 1, False, 5, 2, True, 8, 1, False, False,
                      0xFFFF, False),
    "single": Profile("single", 4, 2, 0, 4, False, 0, 0, False, 6, 1, False, True,
                      0, False),
}


@dataclass(frozen=True)
class WideSequenceProfile(Profile):
    """A layout whose PROF_SEQ width field lies outside 1 to 8, sent with 8 sequence bytes."""
    seq_field: int = 8

    def registers(self):
        images = Profile.registers(self)
        images["PROF_SEQ"] = self.seq_offset | self.seq_field << 8 | self.seq_little << 16
        return images


def wide_sequence_profile(field, little):
    name = "mold64_seq%d%s" % (field, "_le" if little else "")
    return name, WideSequenceProfile(name, 0, 10, 10, 8, little, 18, 2, False, 20, 2, False,
                                     False, 0xFFFF, True, field)


PROFILES.update(wide_sequence_profile(field, little)
                for field in (0, 9, 12, 15) for little in (False, True))

RESET_PROFILE = PROFILES["mold64"]


def put(value, width, little):
    data = value.to_bytes(width, "big") if width else b""
    return data[::-1] if little else data


def encode_message(profile, body):
    length = len(body) + profile.length_width if profile.length_inclusive else len(body)
    return put(length, profile.length_width, profile.length_little) + bytes(body)


def encode_payload(profile, session, seq, messages, count=None):
    header = bytearray(profile.first_message)
    if profile.session_width:
        header[profile.session_offset:profile.session_offset + profile.session_width] = \
            bytes(session).ljust(profile.session_width, b"\0")[:profile.session_width]
    seq_bytes = put(seq % profile.seq_modulus, profile.seq_width, profile.seq_little)
    header[profile.seq_offset:profile.seq_offset + profile.seq_width] = seq_bytes
    if count is None:
        count = len(messages)
    if profile.count_width:
        count_bytes = put(count, profile.count_width, profile.count_little)
        header[profile.count_offset:profile.count_offset + profile.count_width] = count_bytes
    return bytes(header) + b"".join(encode_message(profile, body) for body in messages)
