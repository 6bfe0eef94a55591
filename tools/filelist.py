"""Reading of the rtl/*.f file lists shared by lint, elaboration and synthesis."""

import re
import shlex
from pathlib import Path

TOP_LINE = re.compile(r"^\s*//\s*top:\s*(\S+)")
MODULE_LINE = re.compile(r"^\s*module\s+(?:automatic\s+|static\s+)?([A-Za-z_]\w*)", re.MULTILINE)
PACKAGE_LINE = re.compile(r"^\s*package\s+([A-Za-z_]\w*)", re.MULTILINE)
COMMENT = re.compile(r"//.*?$|/\*.*?\*/", re.MULTILINE | re.DOTALL)


class FileListError(Exception):
    pass


class FileList:
    def __init__(self, path, root):
        self.path = Path(path)
        self.root = Path(root)
        self.top = None
        self.files = []
        self.options = []  # defines, parameters and include folders as written
        self._read()

    def _read(self):
        if not self.path.is_file():
            raise FileListError(f"{self.path}: file list missing")
        words = []
        for line in self.path.read_text().splitlines():
            match = TOP_LINE.match(line)
            if match:
                self.top = match.group(1)
                continue
            line = re.sub(r"(^|\s)(//|#).*$", "", line)
            words += shlex.split(line)
        if self.top is None:
            raise FileListError(f"{self.path}: no '// top: NAME' line")
        for word in words:
            if word.startswith(("-G", "-D", "+define+", "-I", "+incdir+")):
                self.options.append(word)
            elif word.startswith(("-", "+")):
                raise FileListError(f"{self.path}: option {word} is not understood")
            else:
                source = self.root / word
                if not source.is_file():
                    raise FileListError(f"{self.path}: {word} is missing")
                self.files.append(source)
        if not self.files:
            raise FileListError(f"{self.path}: no source files")

    @property
    def parameters(self):
        return [o for o in self.options if o.startswith("-G")]

    @property
    def defines(self):
        found = []
        for option in self.options:
            if option.startswith("-D"):
                found.append(option[2:])
            elif option.startswith("+define+"):
                found += [d for d in option[len("+define+"):].split("+") if d]
        return found

    @property
    def includes(self):
        found = []
        for option in self.options:
            if option.startswith("-I"):
                found.append(option[2:])
            elif option.startswith("+incdir+"):
                found += [d for d in option[len("+incdir+"):].split("+") if d]
        return found

    def macro_models(self):
        return [f for f in self.files if f.parent.name == "macros"]

    def design_files(self):
        return [f for f in self.files if f.parent.name != "macros"]

    def modules(self):
        """Module names defined in each listed file, macro models included."""
        found = {}
        for source in self.files:
            text = COMMENT.sub("", source.read_text())
            for name in MODULE_LINE.findall(text):
                found[name] = source
        return found

    def tops(self):
        """The named top if it is listed, else every design module nothing instantiates.

        The second case holds while the file list has only the package and the
        wrappers, before the top module exists.
        """
        modules = self.modules()
        if self.top in modules:
            return [self.top], True
        texts = [MODULE_LINE.sub("", COMMENT.sub("", f.read_text())) for f in self.files]
        roots = []
        for name, source in modules.items():
            if source.parent.name == "macros":
                continue
            pattern = re.compile(r"\b" + re.escape(name) + r"\b\s*(#|[A-Za-z_]\w*\s*\()")
            if not any(pattern.search(text) for text in texts):
                roots.append(name)
        if not roots:
            raise FileListError(f"{self.path}: no module to elaborate")
        return sorted(roots), False
