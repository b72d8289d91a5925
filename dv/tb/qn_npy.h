// NumPy .npy writer for the reference script

#ifndef QN_NPY_H
#define QN_NPY_H

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

inline bool write_npy(const std::string& path, const char* dtype, std::vector<uint32_t> shape,
                      const void* data, size_t bytes) {
  std::string header = std::string("{'descr': '") + dtype + "', 'fortran_order': False, 'shape': (";
  for (uint32_t dim : shape) header += std::to_string(dim) + ", ";
  header += "), }";
  while ((header.size() + 11) % 64) header += ' ';
  header += '\n';
  FILE* file = fopen(path.c_str(), "wb");
  if (!file) return false;
  uint16_t length = uint16_t(header.size());
  fwrite("\x93NUMPY\x01\x00", 1, 8, file);
  fwrite(&length, 2, 1, file);
  fwrite(header.data(), 1, header.size(), file);
  fwrite(data, 1, bytes, file);
  fclose(file);
  return true;
}

#endif
