import re
from pathlib import Path

_ENUM_WIDTH = re.compile(r"typedef\s+enum\s+logic\s*\[(\d+):0\]\s*\{[^}]*\}\s*(\w+)\s*;", re.S)
_PARAM = re.compile(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);")
_STRUCT = re.compile(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", re.S)
_FIELD = re.compile(r"^\s*(\w+)\s*((?:\[[^\]]+\]\s*)*)(\w+)\s*;", re.M)


class StructLayout:
    """Bit layout of a packed struct, first field at the most significant end."""

    def __init__(self, name, fields):
        self.name = name
        self.fields = {}
        position = sum(width * count for _, width, count, _ in fields)
        self.width = position
        for field_name, width, count, dims in fields:
            position -= width * count
            self.fields[field_name] = (position, width, count, dims)

    def pack(self, values):
        word = 0
        for field_name, value in values.items():
            lsb, width, count, _ = self.fields[field_name]
            if count == 1 and not isinstance(value, (list, tuple)):
                word |= (int(value) & ((1 << width) - 1)) << lsb
            else:
                for i, element in enumerate(value):
                    word |= (int(element) & ((1 << width) - 1)) << (lsb + i * width)
        return word

    def unpack(self, word):
        word = int(word)
        out = {}
        for field_name, (lsb, width, count, _) in self.fields.items():
            raw = (word >> lsb) & ((1 << (width * count)) - 1)
            if count == 1:
                out[field_name] = raw
            else:
                out[field_name] = [(raw >> (i * width)) & ((1 << width) - 1) for i in range(count)]
        return out


def _evaluate(expression, params):
    expression = expression.split("//")[0]
    expression = re.sub(r"\b(\w+)\b", lambda m: str(params.get(m.group(1), m.group(1))), expression)
    return int(eval(expression, {"__builtins__": {}}))


def read_layouts(pkg_path):
    text = Path(pkg_path).read_text()
    params = {}
    for name, expression in _PARAM.findall(text):
        params[name] = _evaluate(expression, params)
    type_width = {name: int(msb) + 1 for msb, name in _ENUM_WIDTH.findall(text)}
    type_width["logic"] = 1
    layouts = {}
    for body, name in _STRUCT.findall(text):
        body = re.sub(r"//[^\n]*", "", body)
        fields = []
        for base, dims, field_name in _FIELD.findall(body):
            ranges = re.findall(r"\[([^:\]]+):([^\]]+)\]", dims)
            sizes = [_evaluate(msb, params) - _evaluate(lsb, params) + 1 for msb, lsb in ranges]
            element = type_width[base] if base in type_width else layouts[base].width
            # the innermost range is the element width, outer ranges are the array
            if sizes:
                element *= sizes[-1]
                count = 1
                for size in sizes[:-1]:
                    count *= size
                if len(sizes) > 2:
                    raise ValueError(f"{name}.{field_name}: more than two packed dimensions")
            else:
                count = 1
            fields.append((field_name, element, count, sizes))
        layouts[name] = StructLayout(name, fields)
        type_width[name] = layouts[name].width
    return layouts, params
