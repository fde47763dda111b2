import re
import sys


def block_end(text, start):
    depth = 0
    for index in range(text.index("{", start), len(text)):
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return index + 1
    raise ValueError("unbalanced group at %d" % start)


def pins(text):
    found = {}
    for match in re.finditer(r'^\s*pin\("([^"]+)"\)\s*\{', text, re.M):
        found[match.group(1)] = (match.start(), block_end(text, match.start()))
    return found


def timing_groups(block):
    groups = []
    for match in re.finditer(r"^\s*timing\(\)\s*\{", block, re.M):
        groups.append(block[match.start():block_end(block, match.start())])
    return groups


def clocked(group):
    return "timing_type : rising_edge;" in group


# The first model has every arc but the clock-to-output arc of an output that also has an arc
# from an input. The second model, made with every input false, has those.
base_path, clocked_path, out_path = sys.argv[1:4]
base = open(base_path).read()
extra = open(clocked_path).read()
extra = re.sub(r"\btemplate_(\d+)\b", r"clocked_template_\1", extra)

# OUTPUT ARCS
extra_pins = pins(extra)
inserts = []
added = 0
for name, (start, end) in pins(base).items():
    block = base[start:end]
    if "direction : output;" not in block or any(map(clocked, timing_groups(block))):
        continue
    if name not in extra_pins:
        continue
    groups = [g for g in timing_groups(extra[slice(*extra_pins[name])]) if clocked(g)]
    if groups:
        inserts.append((end - 1, "".join(groups) + "\n    "))
        added += 1
for position, text in sorted(inserts, reverse=True):
    base = base[:position] + text + base[position:]

# TABLE TEMPLATES
templates = "".join(
    extra[m.start():block_end(extra, m.start())] + "\n"
    for m in re.finditer(r"^\s*lu_table_template\(clocked_template_\d+\)\s*\{", extra, re.M))
anchor = re.search(r"^\s*(type \(|cell \()", base, re.M).start()
base = base[:anchor] + templates + base[anchor:]

open(out_path, "w").write(base)
print("sta_model_merge: %s clocked_arcs_added %d" % (out_path, added))
