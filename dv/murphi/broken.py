import pathlib
import sys

out = pathlib.Path(sys.argv[1])
life = pathlib.Path("harq_life.m").read_text()
pipe = pathlib.Path("harq_pipe.m").read_text()


def edit(text, old, new):
    if old not in text:
        sys.exit(f"edit target missing: {old!r}")
    return text.replace(old, new)


broken = edit(life, "    e_disabled := true;\n    if e_owned then e_inv := true; else e_valid := false; endif;",
              "    e_disabled := true;")
broken = edit(broken, "      if j_mode[j] = M_DIS | j_killed[j]", "      if j_killed[j]")
(out / "disable_keeps_valid.m").write_text(broken)
(out / "flush_ignores_owner.m").write_text(
    edit(life, "    if e_owned then e_inv := true; else e_valid := false; endif;\n  case DISABLE",
         "    e_valid := false;\n  case DISABLE"))
(out / "no_bypass.m").write_text(edit(pipe, "      if wr.op != OP_NONE & wr.addr = md.addr then", "      if false then"))
