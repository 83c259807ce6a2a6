# Block layout under its macro name
import pya

layout = pya.Layout()
layout.read(source)  # noqa: F821
layout.cell(old).name = new  # noqa: F821
layout.write(target)  # noqa: F821
print(f"rename_gds: {old} written as {new} to {target}")  # noqa: F821
