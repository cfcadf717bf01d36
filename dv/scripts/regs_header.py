"""Register names, addresses and field values read from sw/nyk_fec_regs.h."""
import os
import re

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HEADER = os.path.join(ROOT, "sw", "nyk_fec_regs.h")
PREFIX = "NYK_"


class HeaderError(Exception):
    pass


def _c_to_python(text):
    text = re.sub(r"\(unsigned\)", "", text)
    text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", text)
    return text


class RegisterHeader:
    def __init__(self, path=HEADER):
        self.path = path
        self.objects = {}
        self.functions = {}
        with open(path) as handle:
            text = handle.read().replace("\\\n", " ")
        for line in text.splitlines():
            match = re.match(r"\s*#define\s+(\w+)\(([^)]*)\)\s+(.*)$", line)
            if match:
                self.functions[match.group(1)] = (match.group(2).strip(), match.group(3).strip())
                continue
            match = re.match(r"\s*#define\s+(\w+)\s+(.+?)\s*(/\*.*)?$", line)
            if match:
                self.objects[match.group(1)] = match.group(2).strip()

    def names(self):
        return sorted(self.objects)

    def value(self, name, depth=0):
        """Integer value of an object-like macro, following other macros."""
        if depth > 8:
            raise HeaderError(f"{name} does not resolve")
        if name not in self.objects:
            raise HeaderError(f"{name} is not defined in {os.path.basename(self.path)}")
        expression = _c_to_python(self.objects[name])
        for other in set(re.findall(r"\b" + PREFIX + r"\w+", expression)):
            expression = re.sub(r"\b" + other + r"\b", str(self.value(other, depth + 1)),
                                expression)
        if not re.fullmatch(r"[0-9a-fA-Fx()+\-*|&<> ]+", expression):
            raise HeaderError(f"{name} has an expression this parser does not take: {expression}")
        return int(eval(expression))  # noqa: S307 - digits and operators only

    def call(self, name, argument):
        """Value of a one-argument macro such as NYK_THRESHOLD(e)."""
        if name not in self.functions:
            raise HeaderError(f"{name}() is not defined in {os.path.basename(self.path)}")
        parameter, body = self.functions[name]
        if "?" in body:
            raise HeaderError(f"{name}() is a conditional macro, use its named values")
        expression = _c_to_python(re.sub(r"\b" + parameter + r"\b", f"({int(argument)})", body))
        if not re.fullmatch(r"[0-9a-fA-Fx()+\-*|&<> ]+", expression):
            raise HeaderError(f"{name}() has an expression this parser does not take")
        return int(eval(expression))  # noqa: S307 - digits and operators only

    def resolve(self, token):
        """A case-file token: hex digits as they are, else header names joined by '|'."""
        token = str(token)
        if re.fullmatch(r"[0-9a-fA-F]+", token):
            return int(token, 16)
        value = 0
        for part in token.split("|"):
            match = re.fullmatch(r"(\w+)\((\d+)\)", part)
            if match:
                value |= self.call(PREFIX + match.group(1), match.group(2))
            elif re.fullmatch(r"[0-9a-fA-F]+", part):
                value |= int(part, 16)
            else:
                value |= self.value(PREFIX + part)
        return value
